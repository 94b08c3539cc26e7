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
# Every net inside ust_jrot_gram and the stand-ins, and the order registers of wrap_jgram, is
# left unmatched, so that the partition of each result runs from the ports through the held
# operands, the slice registers and both combines.
[match *]
gold-nomatch /^u_gram\..*/
gate-nomatch /^u_gram\..*/
gold-nomatch /^(phase|gap|beat|half|slice|last|beat_data|out_valid|out_alpha|out_beta|out_gamma|out_tag)$/
gate-nomatch /^(phase|gap|beat|half|slice|last|beat_data|out_valid|out_alpha|out_beta|out_gamma|out_tag)$/

[partition *]
merge /^gram_out_(alpha|beta|gamma)$/

# k-induction through sby
[strategy sby]
use sby
depth 60
