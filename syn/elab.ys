read_slang -f rtl/lhn.f --top lhn_top
hierarchy -check -top lhn_top
proc
flatten
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
stat
