[gold]
read_slang -D MKL1_NO_SVA --top {top} -f gold.f
prep -top {top}
async2sync

[gate]
read_slang -D MKL1_NO_SVA --top {top} -f gate.f
prep -top {top}
async2sync

# The capture takes the park flag only with a park, which only a live core
# pass makes. The flag and the nets that qualify it are kept out of the
# matching, so the partition of the capture state sees that implication.
[match *]
gold-nomatch *park_load*
gate-nomatch *park_load*
gold-nomatch *park_valid*
gate-nomatch *park_valid*
gold-nomatch *core_live*
gate-nomatch *core_live*

[strategy sat]
use sat
depth 5
