[gold]
read_slang -D MKL1_NO_SVA --top {top} -f gold.f
prep -top {top}
async2sync

[gate]
read_slang -D MKL1_NO_SVA --top {top} -f gate.f
prep -top {top}
async2sync

# The stored store flag is read only through a set bit of the thread select,
# and that bit is set only in a cycle that also loads the flag, so its reset
# value is never read. Both registers are kept out of the matching, so the
# induction sees the select together with the flag.
[match *]
gold-nomatch *train_store_q*
gate-nomatch *train_store_q*
gold-nomatch *train_select_q*
gate-nomatch *train_select_q*

[strategy sat]
use sat
depth 5
