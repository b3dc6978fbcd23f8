read_slang --ignore-assertions -f rtl/dcb_top.f --top dcb_top
hierarchy -check -top dcb_top
proc
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
