[options]
mode bmc
depth 16

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -D MDN_CHANNELS=2 -D MDN_WAYS=2 -D MDN_GROUP_WIDTH=4 -D MDN_BLOCKS=8 -D MDN_PAGES=8 -D MDN_CACHE_LINES=8 -I rtl/pkg -I rtl/lib -f formal/mapc/replay.f --top mdn_fv_replay
prep -top mdn_fv_replay
# Give every undefined bit a free value before the AIG flow optimizes
flatten
techmap
opt_clean
setundef -anyseq

[files]
rtl/pkg rtl/pkg
rtl/lib rtl/lib
rtl/mapc rtl/mapc
formal/lib formal/lib
formal/mapc formal/mapc
