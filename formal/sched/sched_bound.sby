[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D MDN_CHANNELS=2 -D MDN_WAYS=2 -D MDN_GROUP_WIDTH=4 -D MDN_BLOCKS=8 -D MDN_PAGES=8 -D MDN_CACHE_LINES=64 -I rtl/pkg -I rtl/lib -f formal/sched/files.f --top mdn_fv_sched_bound
prep -top mdn_fv_sched_bound
flatten
memory_map
opt -full
splitcells
opt_clean
opt -full
splitcells
opt_clean

[files]
rtl/pkg rtl/pkg
rtl/lib rtl/lib
rtl/sched rtl/sched
formal/lib formal/lib
formal/sched formal/sched
