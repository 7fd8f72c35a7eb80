[gold]
read_slang -D MKL1_NO_SVA --top {top} -f gold.f
prep -top {top}
async2sync

[gate]
read_slang -D MKL1_NO_SVA --top {top} -f gate.f
prep -top {top}
async2sync

# The capture takes the park flag only with a park, so the flag itself is
# not compared, only the capture state it feeds.
[match *]
gold-nomatch *park_load*
gate-nomatch *park_load*

[strategy sat]
use sat
depth 5
