[tasks]
miss_bmc miss
miss_cover miss
btic_bmc btic
btic_cover btic

[options]
miss_bmc: mode bmc
miss_bmc: depth 8
btic_bmc: mode bmc
btic_bmc: depth 7
miss_cover: mode cover
miss_cover: depth 10
btic_cover: mode cover
btic_cover: depth 10

[engines]
miss_bmc: abc bmc3
btic_bmc: abc bmc3
miss_cover: smtbmc yices
btic_cover: smtbmc yices

[script]
miss: read_slang -f formal/fetch/fetch_miss.f --top ams_fetch_order_harness
btic: read_slang -f formal/fetch/fetch_btic.f --top ams_fetch_order_harness -G COVER_HIT=1
prep -top ams_fetch_order_harness

[files]
rtl
formal
