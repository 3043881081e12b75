read_slang --top qs_ddrc -f rtl/qs.f
hierarchy -check -top qs_ddrc
proc
flatten
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
check -assert -noinit
