[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D MDN_CHANNELS=2 -D MDN_WAYS=2 -D MDN_GROUP_WIDTH=4 -D MDN_BLOCKS=8 -D MDN_PAGES=8 -D MDN_CACHE_LINES=64 -I rtl/pkg -I rtl/lib -f formal/parity/desc.f --top mdn_fv_parity_desc
prep -top mdn_fv_parity_desc

[files]
rtl/pkg rtl/pkg
rtl/lib rtl/lib
rtl/parity rtl/parity
formal/parity formal/parity
