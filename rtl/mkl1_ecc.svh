// SECDED (72,64) functions, included inside the body of each module using them.
// There is no include guard because every including module needs its own copy.
// H-matrix columns of the data bits: the 56 weight-3 bytes in ascending
// order, then the first eight weight-5 bytes. Check bit k has the column
// with only bit k set.
function automatic logic [63:0][7:0] ecc_columns();
  logic [63:0][7:0] columns;
  int unsigned found;
  columns = '0;
  found   = 0;
  for (int unsigned weight = 3; weight <= 5; weight += 2) begin
    for (int unsigned value = 0; value < 256; value++) begin
      if ($countones(8'(value)) == weight && found < 64) begin
        columns[found] = 8'(value);
        found++;
      end
    end
  end
  return columns;
endfunction

localparam logic [63:0][7:0] EccColumns = ecc_columns();

// A poisoned word gets a weight-2 syndrome, which always decodes as a double
// error whatever the data.
localparam logic [7:0] EccPoisonFlip = 8'h03;

function automatic logic [7:0] ecc_encode(logic [63:0] data);
  logic [7:0] check;
  check = '0;
  for (int unsigned bit_index = 0; bit_index < 64; bit_index++) begin
    check = check ^ (data[bit_index] ? EccColumns[bit_index] : 8'h00);
  end
  return check;
endfunction

function automatic logic [7:0] ecc_encode_poison(logic [63:0] data, logic poison);
  return ecc_encode(data) ^ (poison ? EccPoisonFlip : 8'h00);
endfunction

function automatic logic [7:0] ecc_syndrome(logic [63:0] data, logic [7:0] check);
  return ecc_encode(data) ^ check;
endfunction

function automatic logic [63:0] ecc_flip_mask(logic [7:0] syndrome);
  logic [63:0] flip;
  for (int unsigned bit_index = 0; bit_index < 64; bit_index++) begin
    flip[bit_index] = syndrome == EccColumns[bit_index];
  end
  return flip;
endfunction

function automatic logic [63:0] ecc_correct(logic [63:0] data, logic [7:0] syndrome);
  return data ^ ecc_flip_mask(syndrome);
endfunction

// Nonzero syndrome naming a data or check column
function automatic logic ecc_single(logic [7:0] syndrome);
  return ($countones(syndrome) == 1) || (|ecc_flip_mask(syndrome));
endfunction

function automatic logic ecc_double(logic [7:0] syndrome);
  return (syndrome != 8'h00) && !ecc_single(syndrome);
endfunction

// Stored word with its check bits; 64 bits alone in a build without SECDED.
// The including module gives EnableSecded.
function automatic mkl1_pkg::code_word_t encode(logic [63:0] data, logic poison);
  if (EnableSecded) return {ecc_encode_poison(data, poison), data};
  return mkl1_pkg::code_word_t'(data);
endfunction
