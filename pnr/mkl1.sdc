# Times are in picoseconds, the time unit of the ASAP7 libraries.
set clk_period 2353.0
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# PORT BUDGETS
# The same shares as the synthesis constraints. Each port has a maximum delay
# for setup and a minimum delay for hold at the edge of the block.
proc budget {share} {
  global clk_period
  return [expr {$share * $clk_period}]
}

set input_min [budget 0.02]
set output_min [budget -0.02]

proc constrain_inputs {ports max_share} {
  global input_min
  set_input_delay -clock clk_i -max [budget $max_share] [get_ports $ports]
  set_input_delay -clock clk_i -min $input_min [get_ports $ports]
}

proc constrain_outputs {ports max_share} {
  global output_min
  set_output_delay -clock clk_i -max [budget $max_share] [get_ports $ports]
  set_output_delay -clock clk_i -min $output_min [get_ports $ports]
}

# CORE
# The page index arrives late from the TLB. Only its low bits are used
# before the request register, in the way prediction's compare on the path
# to the data bank enables.
constrain_inputs {core_req_valid_i core_req_i} 0.25
constrain_inputs {core_req_ppn_i} 0.60
constrain_outputs {core_req_ready_o core_rsp_valid_o core_rsp_o core_wake_o} 0.25

# L2 LINKS
constrain_inputs {
  l2_active_i
  l2_req_credit_i
  l2_rsp_valid_i l2_rsp_i
  l2_dat_valid_i l2_dat_i
  l2_snp_valid_i l2_snp_i
  l1_rsp_credit_i
  l1_dat_credit_i
} 0.25
constrain_outputs {
  l1_active_o
  l2_req_valid_o l2_req_o
  l2_rsp_credit_o
  l2_dat_credit_o
  l2_snp_credit_o
  l1_rsp_valid_o l1_rsp_o
  l1_dat_valid_o l1_dat_o
} 0.25

# APB AND INTERRUPT
constrain_inputs {psel_i penable_i pwrite_i paddr_i pwdata_i pstrb_i pprot_i} 0.30
constrain_outputs {pready_o prdata_o pslverr_o irq_o} 0.30

# RESET
# The reset is asserted asynchronously and released through the reset
# synchronizer, so no timed path starts at the port. Its delays still bound
# the port for the report of unconstrained ports.
constrain_inputs {rst_ni} 0.25
set_false_path -from [get_ports rst_ni]

# LOADS
# Every output drives the input of a flop of a neighbouring block.
set_load -pin_load 1.0 [all_outputs]
