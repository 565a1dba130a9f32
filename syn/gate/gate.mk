# gate-level runs on the synthesized register block, at the parameters of its unit test

GATE_TOP := acb_regs
GATE_RTL := rtl/acb_regs.sv
GATE_PARAMS := NUM_SOCKETS=4 HT_DEPTH=128 RT_DEPTH=128 SF_ENTRIES=1024 SF_WAYS=4
GATE_TEST_TOP := tb_regs
GATE_TEST_LIST := dv/unit/regs/regs.f
GATE_RESET_TOP := tb_regs_reset
GATE_RESET_TB := syn/gate/tb_regs_reset.sv
GATE_SEED := 1

# reset test of the whole top at its least build, from unknown state
GATE_TOP_DIR := $(BUILD)/gate-top
GATE_TOP_PARAMS := NUM_SOCKETS=2 HT_DEPTH=64 RT_DEPTH=64 SF_ENTRIES=1024 SF_WAYS=4
GATE_TOP_RESET_TB := syn/gate/tb_top_reset.sv
GATE_TOP_TEST_ARGS := $(addprefix -G,$(GATE_TOP_PARAMS)) +TEST=read_shared +SEED=1
