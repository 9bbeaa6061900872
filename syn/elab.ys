# Whole-design elaboration checks
read_slang -f rtl/ntv_top.f --top ntv_top
hierarchy -check -top ntv_top
proc
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
check -assert
stat -top ntv_top
