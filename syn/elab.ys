read_slang -f rtl/yl2.f --top yl2_top
hierarchy -check -top yl2_top
proc
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
flatten
check -assert
