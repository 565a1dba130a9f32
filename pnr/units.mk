# units laid out on their own, one layout at a time

PNR_UNITS := sf fpk ht regs

# synthesized with the unit constraints of make synth, which the layout's constraints also read
PNR_SYNTH_SDC := syn/unit.sdc

# snoop-filter slice at 4096 entries of 4 ways, so every way of both banks is a ram macro
PNR_TOP_sf := acb_sf
PNR_PARAMS_sf := SF_ENTRIES=4096 SF_WAYS=4
PNR_UTILIZATION_sf := 40

PNR_TOP_fpk := acb_fpk
PNR_PARAMS_fpk :=
PNR_UTILIZATION_fpk := 50

# home tracker of one slice at the least depth, 16 entries
PNR_TOP_ht := acb_ht
PNR_PARAMS_ht := HT_DEPTH=64
PNR_UTILIZATION_ht := 50

PNR_TOP_regs := acb_regs
PNR_PARAMS_regs :=
PNR_UTILIZATION_regs := 50
