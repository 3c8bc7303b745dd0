[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D MDN_CHANNELS=2 -D MDN_WAYS=2 -D MDN_GROUP_WIDTH=4 -D MDN_BLOCKS=8 -D MDN_PAGES=8 -D MDN_CACHE_LINES=64 -I rtl/pkg -I rtl/lib -f formal/sched/core.f formal/sched/mdn_fv_sched_priority.sv --top mdn_fv_sched_priority
prep -top mdn_fv_sched_priority
flatten
setundef -undriven -anyseq
opt_clean

[files]
rtl/pkg rtl/pkg
rtl/lib rtl/lib
rtl/sched rtl/sched
formal/sched formal/sched
