# Elaboration check of the reduced build
read_slang -f rtl/kd_p16.f --top kd_top
hierarchy -check -top kd_top
proc
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
stat -top kd_top
