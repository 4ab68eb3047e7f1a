# Elaboration checks of the default build
read_slang -Irtl --top atw_ptp -f rtl/atw.f -f dv/models.f
hierarchy -check -top atw_ptp
proc
flatten
opt_clean
check -assert -noinit
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
