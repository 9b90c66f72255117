[tasks]
miss_bmc miss
miss_cover miss
btic_bmc btic
btic_cover btic
calm_bmc calm
calm_cover calm
calm_btic_bmc calm_btic
calm_btic_cover calm_btic
warm_bmc warm
warm_cover warm

[options]
miss_bmc: mode bmc
miss_bmc: depth 8
btic_bmc: mode bmc
btic_bmc: depth 7
miss_cover: mode cover
miss_cover: depth 10
btic_cover: mode cover
btic_cover: depth 10
calm_bmc: mode bmc
calm_bmc: depth 9
calm_cover: mode cover
calm_cover: depth 10
calm_btic_bmc: mode bmc
calm_btic_bmc: depth 9
calm_btic_cover: mode cover
calm_btic_cover: depth 13
warm_bmc: mode bmc
warm_bmc: depth 7
warm_cover: mode cover
warm_cover: depth 7

[engines]
miss_bmc: abc bmc3
btic_bmc: abc bmc3
miss_cover: smtbmc yices
btic_cover: smtbmc yices
calm_bmc: abc bmc3
calm_cover: smtbmc yices
calm_btic_bmc: abc bmc3
calm_btic_cover: smtbmc yices
warm_bmc: abc bmc3
warm_cover: smtbmc yices

[script]
miss: read_slang -f formal/fetch/fetch_miss.f --top ams_fetch_order_harness
btic: read_slang -f formal/fetch/fetch_btic.f --top ams_fetch_order_harness -G COVER_HIT=1 -G CHECK_FRESH=1
calm: read_slang -f formal/fetch/fetch_miss.f --top ams_fetch_order_harness -G CALM=1
calm_btic: read_slang -f formal/fetch/fetch_btic.f --top ams_fetch_order_harness -G CALM=1 -G COVER_HIT=1 -G CHECK_FRESH=1 -G COVER_SEQUENCE=1
warm: read_slang -f formal/fetch/fetch_btic.f --top ams_fetch_order_harness -G CALM=1 -G COVER_HIT=1 -G WARM_BTIC=1 -G CHECK_BYTES=0
prep -top ams_fetch_order_harness
warm: abstract -state -initstates 1 w:u_fetch.u_btic.entry_valid_q w:u_fetch.u_btic.entry_tag_q w:u_fetch.u_btic.entry_lock_q w:u_fetch.u_btic.pointer_q

[files]
rtl
formal
