# units laid out on their own, each one layout at a time

PNR_UNITS := sf fpk

# snoop-filter slice at 4096 entries of 4 ways, so every way of both banks is a ram macro
PNR_TOP_sf := acb_sf
PNR_PARAMS_sf := SF_ENTRIES=4096 SF_WAYS=4
PNR_UTILIZATION_sf := 40

PNR_TOP_fpk := acb_fpk
PNR_PARAMS_fpk :=
PNR_UTILIZATION_fpk := 50
