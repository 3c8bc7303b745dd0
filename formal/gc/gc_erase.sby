[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D MDN_CHANNELS=2 -D MDN_WAYS=2 -D MDN_GROUP_WIDTH=4 -D MDN_BLOCKS=8 -D MDN_PAGES=8 -D MDN_CACHE_LINES=64 -I rtl/pkg -I rtl/lib -G FirstBeatVictim=1 -f formal/gc/files.f --top mdn_fv_gc_erase
prep -top mdn_fv_gc_erase

[files]
rtl/pkg rtl/pkg
rtl/lib rtl/lib
rtl/front rtl/front
rtl/gc rtl/gc
formal/gc formal/gc
