[tasks]
itcm
dtcm

[options]
mode prove

[engines]
abc pdr

[script]
! bash formal/common/slang_compat.sh
itcm: read_slang -f formal/tcm/tcm.f --top ams_itcm
dtcm: read_slang -f formal/tcm/tcm.f --top ams_dtcm
itcm: prep -top ams_itcm
dtcm: prep -top ams_dtcm

[files]
rtl
formal
