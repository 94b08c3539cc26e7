[gold]
read_verilog -sv -Igold/rtl/include jgram_blocks.v gold/rtl/jev/rot/ust_jrot_gram.v wrap_jgram.v
prep -top wrap_jgram
flatten
setattr -unset keep
opt_clean

[gate]
read_verilog -sv -Igate/rtl/include jgram_blocks.v gate/rtl/jev/rot/ust_jrot_gram.v wrap_jgram.v
prep -top wrap_jgram
flatten
setattr -unset keep
opt_clean

# The keep attributes of the input register's copies are dropped, so that the operand bits that
# no stand-in reads are removed.
# Only the ports are matched. A matched net would become a free input of the partitions that
# read it, so the order, the column shape, the start flag and every register of the unit stay
# inside them, each side with its own.
[match *]
gold-nomatch /^u_gram\..*/
gate-nomatch /^u_gram\..*/
gold-nomatch /^(phase|half|slice|last|two|two_held|shape_free|started|beat_data|out_valid|out_alpha|out_beta|out_gamma|out_tag|busy|shown|shown_late)$/
gate-nomatch /^(phase|half|slice|last|two|two_held|shape_free|started|beat_data|out_valid|out_alpha|out_beta|out_gamma|out_tag|busy|shown|shown_late)$/

# Property-directed reachability rather than k-induction, because the unmatched registers of the
# two sides agree only in reachable states and a gap between beats has no bound. X-propagation
# is off, so that every register that reset does not clear starts from a value of its own on each
# side. With it on, eqy gives that free start to the gate side only and starts gold's as X,
# and a gate result would then pass wherever gold's is X.
[strategy pdr]
use sby
engine abc pdr
xprop off
