# synthesis of the default build for ASAP7 at the slow corner
SYNTH_BUILD := $(BUILD)/synth
SYNTH_PLATFORM ?= $(FLOW_HOME)/platforms/asap7
SYNTH_LIB_DIR := $(SYNTH_PLATFORM)/lib/NLDM
SYNTH_LEF_DIR := $(SYNTH_PLATFORM)/lef
SYNTH_VT ?= RVT
SYNTH_FILE_LIST ?= cnr_rx_32.f
SYNTH_OUT ?= $(SYNTH_BUILD)/cnr_rx_32
SYNTH_PARAMS ?=
SYNTH_THREADS ?= $(shell nproc)
SYNTH_EFFORT ?= medium

SYNTH_CELL_LIBS := $(foreach group,AO INVBUF OA SIMPLE, \
  $(wildcard $(SYNTH_LIB_DIR)/asap7sc7p5t_$(group)_$(SYNTH_VT)_SS_nldm_*.lib.gz)) \
  $(wildcard $(SYNTH_LIB_DIR)/asap7sc7p5t_SEQ_$(SYNTH_VT)_SS_nldm_*.lib)
SYNTH_MACROS := fakeram7_2048x39 fakeram7_256x256 fakeram7_256x34 fakeram7_256x32 fakeram7_128x64 \
  fakeram7_64x256 fakeram7_64x28 fakeram7_64x25 fakeram7_64x21 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
SYNTH_MACRO_LIBS := $(foreach macro,$(SYNTH_MACROS),$(SYNTH_LIB_DIR)/$(macro).lib)
SYNTH_LEFS := $(SYNTH_LEF_DIR)/asap7_tech_1x_201209.lef \
  $(wildcard $(SYNTH_LEF_DIR)/asap7sc7p5t_28_R_1x_*.lef) \
  $(foreach macro,$(SYNTH_MACROS),$(SYNTH_LEF_DIR)/$(macro).lef)
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_UNITS := u_regs u_ingest u_mf u_acq u_burst_ctrl u_replay u_timing u_eq u_carrier u_output
SYNTH_UNIT_MODULES := $(patsubst u_%,cnr_%,$(SYNTH_UNITS))
SYNTH_TOP ?= cnr_rx

# the whole block registers its reset at the top and is timed without exceptions; a unit alone and the
# decoder bank still take the reset exception of the placement constraints
SYNTH_SDC_cnr_rx := syn/cnr_rx.sdc
SYNTH_SDC = $(or $(SYNTH_SDC_$(SYNTH_TOP)),syn/cnr_rx_preplace.sdc)

# the decoder bank, whose units and engines stay modules like the demodulator's
SYNTH_UNITS_cnr_ldpc := u_regs u_intake u_pool u_sched u_output
SYNTH_UNIT_MODULES_cnr_ldpc := cnr_ldpc_regs cnr_ldpc_intake cnr_ldpc_pool cnr_ldpc_sched cnr_ldpc_output \
  cnr_ldpc_engine

# each unit alone, with the parameters that the 32-carrier top gives it
SYNTH_PARAMS_cnr_regs := NUM_CARRIERS=32 MAX_PREAMBLE=128 ETA_ENTRIES=17 QUEUE_DEPTH=16 FF_TAPS=8
SYNTH_PARAMS_cnr_ingest := NUM_CARRIERS=32
SYNTH_PARAMS_cnr_mf := NUM_CARRIERS=32
SYNTH_PARAMS_cnr_acq := NUM_CARRIERS=32 MAX_PREAMBLE=128 ETA_ENTRIES=17
SYNTH_PARAMS_cnr_burst_ctrl := NUM_CARRIERS=32 MAX_PREAMBLE=128 REPLAY_DEPTH=512 QUEUE_DEPTH=16
SYNTH_PARAMS_cnr_replay := NUM_CARRIERS=32 REPLAY_DEPTH=512
SYNTH_PARAMS_cnr_timing := NUM_CARRIERS=32 MAX_PREAMBLE=128
SYNTH_PARAMS_cnr_eq := NUM_CARRIERS=32 FF_TAPS=8
SYNTH_PARAMS_cnr_carrier := NUM_CARRIERS=32
SYNTH_PARAMS_cnr_output := NUM_CARRIERS=32 QUEUE_DEPTH=16

# units of the decoder bank, from their own file lists
SYNTH_PARAMS_cnr_ldpc_engine := NUM_CARRIERS=32
SYNTH_FILE_LIST_cnr_ldpc_engine := cnr_ldpc_engine.f
SYNTH_PARAMS_cnr_ldpc_intake := NUM_CARRIERS=32 CMD_DEPTH=16
SYNTH_PARAMS_cnr_ldpc_pool := NUM_CARRIERS=32 NUM_ENGINES=2
SYNTH_PARAMS_cnr_ldpc_sched := NUM_CARRIERS=32 NUM_ENGINES=2
SYNTH_PARAMS_cnr_ldpc_output := NUM_ENGINES=2
SYNTH_PARAMS_cnr_ldpc_regs := NUM_CARRIERS=32 NUM_ENGINES=2 CMD_DEPTH=16
SYNTH_FILE_LIST_cnr_ldpc_intake := cnr_ldpc_32.f
SYNTH_FILE_LIST_cnr_ldpc_pool := cnr_ldpc_32.f
SYNTH_FILE_LIST_cnr_ldpc_sched := cnr_ldpc_32.f
SYNTH_FILE_LIST_cnr_ldpc_output := cnr_ldpc_32.f
SYNTH_FILE_LIST_cnr_ldpc_regs := cnr_ldpc_32.f
SYNTH_LDPC_UNIT_MODULES := cnr_ldpc_intake cnr_ldpc_pool cnr_ldpc_sched cnr_ldpc_output cnr_ldpc_regs

.PHONY: synth synth-units synth-ldpc synth-ldpc-units
synth:
	@test -n "$(SYNTH_CELL_LIBS)" || { echo "synth: no $(SYNTH_VT) SS cell libraries in $(SYNTH_LIB_DIR)"; exit 1; }
	@mkdir -p $(SYNTH_OUT)
	SYNTH_OUT=$(abspath $(SYNTH_OUT)) SYNTH_RTL_DIR=$(RTL_DIR) SYNTH_TOP=$(SYNTH_TOP) \
	SYNTH_FILE_LIST=$(SYNTH_FILE_LIST) SYNTH_PARAMS="$(SYNTH_PARAMS)" SYNTH_UNITS="$(if $(filter cnr_rx,$(SYNTH_TOP)),$(SYNTH_UNITS),$(SYNTH_UNITS_$(SYNTH_TOP)))" \
	SYNTH_UNIT_MODULES="$(if $(filter cnr_rx,$(SYNTH_TOP)),$(SYNTH_UNIT_MODULES),$(SYNTH_UNIT_MODULES_$(SYNTH_TOP)))" \
	SYNTH_THREADS=$(SYNTH_THREADS) SYNTH_EFFORT=$(SYNTH_EFFORT) SYNTH_CELL_LIBS="$(SYNTH_CELL_LIBS)" SYNTH_MACRO_LIBS="$(SYNTH_MACRO_LIBS)" \
	SYNTH_LEFS="$(SYNTH_LEFS)" SYNTH_DONT_USE="$(SYNTH_DONT_USE)" \
	SYNTH_SDC_DIR=syn SYNTH_SDC=$(SYNTH_SDC) \
	  $(GATESYN) --run-record $(SYNTH_OUT)/run.json tools/synth.tcl > $(SYNTH_OUT)/synth.log 2>&1 || \
	  { tail -n 30 $(SYNTH_OUT)/synth.log; exit 1; }
	@! grep "SDC-002" $(SYNTH_OUT)/synth.log || { echo "synth: a constraint was not applied"; exit 1; }
	@grep -E "FLOW-04[012]|PROOF-001" $(SYNTH_OUT)/synth.log
	@cat $(SYNTH_OUT)/results.txt

# the whole decoder bank at 32 carriers and 2 engines, with the demodulator's clock and port budgets
synth-ldpc:
	@$(MAKE) --no-print-directory synth SYNTH_TOP=cnr_ldpc SYNTH_FILE_LIST=cnr_ldpc_32.f SYNTH_OUT=$(SYNTH_BUILD)/cnr_ldpc_32

# the decoder's own units alone, at the parameters that the 32-carrier top gives them
synth-ldpc-units: $(addprefix synth-unit-,$(SYNTH_LDPC_UNIT_MODULES))

synth-units: $(addprefix synth-unit-,$(SYNTH_UNIT_MODULES))

synth-unit-%:
	@$(MAKE) --no-print-directory synth SYNTH_TOP=$* SYNTH_OUT=$(SYNTH_BUILD)/$* SYNTH_PARAMS="$(SYNTH_PARAMS_$*)" \
	  $(if $(SYNTH_FILE_LIST_$*),SYNTH_FILE_LIST=$(SYNTH_FILE_LIST_$*))
