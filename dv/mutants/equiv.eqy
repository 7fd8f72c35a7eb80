[gold]
read_slang -D MKL1_NO_SVA --top {top} -f gold.f
prep -top {top}
async2sync

[gate]
read_slang -D MKL1_NO_SVA --top {top} -f gate.f
prep -top {top}
async2sync

[strategy sat]
use sat
depth 5
