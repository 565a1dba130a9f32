# units laid out on their own, one layout at a time
# Units under 40,000 cells are laid out at the default build. The larger ones take the
# parameters of the least build where that brings them down, and the flit unpacker, whose
# size does not follow a parameter, is laid out whole.

PNR_UNITS := regs cnt fpk icb_home seq ht_lb sf ht fup rt snp odp

# synthesized with the unit constraints of make synth, which the layout's constraints also read
PNR_SYNTH_SDC := syn/unit.sdc

PNR_TOP_regs := acb_regs
PNR_PARAMS_regs :=
PNR_UTILIZATION_regs := 50

PNR_TOP_cnt := acb_cnt
PNR_PARAMS_cnt := NUM_SOCKETS=4 SOURCES=12 POISON_SRC=4
PNR_UTILIZATION_cnt := 50

PNR_TOP_fpk := acb_fpk
PNR_PARAMS_fpk :=
PNR_UTILIZATION_fpk := 50

PNR_TOP_icb_home := acb_icb_home
PNR_PARAMS_icb_home := NUM_SOCKETS=4 PORTS=4
PNR_UTILIZATION_icb_home := 50

# sequencer of one slice at the least depths, 112 entries
PNR_TOP_seq := acb_seq
PNR_PARAMS_seq := ENTRIES=112 LOOKUPS=2 ROUND_LIMIT=4 ROUND_PORTS=1
PNR_UTILIZATION_seq := 50

# home line buffer of one slice with its front end and macros
PNR_TOP_ht_lb := acb_ht_lb
PNR_PARAMS_ht_lb := NUM_SOCKETS=4 LINES=196 READERS=5
PNR_UTILIZATION_ht_lb := 40

# snoop-filter slice at 4096 entries of 4 ways, so every way of both banks is a ram macro
PNR_TOP_sf := acb_sf
PNR_PARAMS_sf := SF_ENTRIES=4096 SF_WAYS=4
PNR_UTILIZATION_sf := 40

# home tracker of one slice at the least depth, 16 entries
PNR_TOP_ht := acb_ht
PNR_PARAMS_ht := HT_DEPTH=64
PNR_UTILIZATION_ht := 50

PNR_TOP_fup := acb_fup
PNR_PARAMS_fup := NUM_SOCKETS=4
PNR_UTILIZATION_fup := 50

# requester tracker of one slice at the least depth, with its line buffer
PNR_TOP_rt := acb_rt
PNR_PARAMS_rt := NUM_SOCKETS=4 RT_DEPTH=64 SLICE=0
PNR_UTILIZATION_rt := 50

# snoop engine of one slice at the least home depth
PNR_TOP_snp := acb_snp
PNR_PARAMS_snp := NUM_SOCKETS=4 HT_DEPTH=64 SLICE=0 DIE_ENTRIES=4 VB_DEPTH=96 SEQ_ID_W=7 LINE_W=7
PNR_UTILIZATION_snp := 50

# on-die port with its commit buffer, at two sockets and the least requester depth; the pins
# of its staging macros need room, which left 18 router violations at 35% utilization
PNR_TOP_odp := acb_odp
PNR_PARAMS_odp := NUM_SOCKETS=2 RT_DEPTH=64 REQ_SRC=4 SNP_SRC=4 RSP_SRC=12 DAT_SRC=12
PNR_UTILIZATION_odp := 30
