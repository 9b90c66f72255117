[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -f formal/btic/btic.f --top ams_btic -G ENTRIES=4
prep -top ams_btic

[files]
rtl
formal
