# ============================================================================
# syn.mk
# Synthesis, timing and layout on ASAP7
# ============================================================================

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------

BUILD        ?= build
UNIT         ?= ncv_top
SYN_ROOT     ?= $(CURDIR)
SYN_BUILD    ?= $(abspath $(BUILD))/syn
SYN_WORK     := $(SYN_BUILD)/orfs

SYN_UNITS    := ncv_dispatch ncv_rename ncv_rob ncv_issue ncv_vrf ncv_ialu \
                ncv_fpu ncv_perm ncv_agu ncv_mem ncv_ras
PNR_UNITS    := ncv_ras ncv_rob ncv_agu ncv_mem ncv_rename ncv_dispatch \
                ncv_issue ncv_vrf ncv_perm ncv_ialu ncv_fpu

# Units past 40,000 cells are laid out on a reduced configuration
PNR_REDUCE_ncv_rob   := rob_entries:16
PNR_REDUCE_ncv_agu   := tlb_entries:4 tlb_misses:1

# ncv_ialu and ncv_fpu still hold over 80,000 cells at one lane, past what
# the flow routes in 24 GB, so each is laid out as the modules of one lane
# and the modules around them
PNR_SLICES_ncv_ialu  := ncv_ialu_mul_slice ncv_ialu_alu_lane ncv_ialu_div_lane ncv_ialu_wbq
PNR_SLICES_ncv_fpu   := ncv_fpu_fma ncv_fpu_divsqrt ncv_fpu_prep ncv_fpu_cvt ncv_fpu_result \
                        ncv_fpu_misc

# ncv_issue, ncv_perm and ncv_mem stay past 89,000 cells at their smallest
# configurations, so each is laid out as those of its modules that stay
# under about 35,000 cells at defaults equal to their instances. The larger
# modules are left out (syn/README.rst section 5).
PNR_SLICES_ncv_issue := ncv_issue_seq ncv_issue_store_seq ncv_issue_scoreboard
PNR_SLICES_ncv_perm  := ncv_perm_reduce ncv_perm_fadd_beat ncv_perm_dest ncv_perm_read \
                        ncv_perm_gather ncv_perm_mask ncv_perm_iota ncv_perm_slide \
                        ncv_perm_instr
PNR_SLICES_ncv_mem   := ncv_mem_wr_ids ncv_mem_ldwb ncv_mem_rdeng ncv_mem_ldindex \
                        ncv_mem_ldold ncv_mem_wr_track ncv_mem_staq ncv_mem_wwalk \
                        ncv_mem_wdog

# The resource sharing pass had not finished after 30 minutes in ncv_mem,
# after 40 minutes in ncv_perm and after 18 minutes in ncv_issue
SYN_ARGS_ncv_mem   := -noshare
SYN_ARGS_ncv_perm  := -noshare
SYN_ARGS_ncv_issue := -noshare

# A slice is synthesized with the settings of its unit
$(foreach unit,$(PNR_UNITS),$(foreach slice,$(PNR_SLICES_$(unit)),\
  $(eval SYN_ARGS_$(slice) ?= $(SYN_ARGS_$(unit)))))

# The front end normally emits one module per instance, so the four lanes of
# ncv_ialu would each be mapped by ABC. With instance caching, instances of
# equal parameters share one module and are mapped once.
SLANG_ARGS_ncv_ialu := --disable-instance-caching=false

ORFS          = $(MAKE) --no-print-directory -C $(FLOW_HOME) \
                DESIGN_CONFIG=$(SYN_ROOT)/syn/config.mk NCV_ROOT=$(SYN_ROOT) \
                WORK_HOME=$(SYN_WORK) UNIT=$(1) NCV_REDUCE="$(2)" \
                NCV_SYNTH_ARGS="$(SYN_ARGS_$(1))" NCV_SLANG_ARGS="$(SLANG_ARGS_$(1))" \
                NCV_GLUE_UNITS="$(3)"
FLOW_NAME     = $(1)$(if $(2),_reduced)
SYN_LOGS      = $(SYN_WORK)/logs/asap7/$(call FLOW_NAME,$(1),$(2))/base

# Source files of a unit with their hashes, written before each run so that
# the linked run can tell a netlist synthesized from other RTL
SYN_SOURCES   = bash $(SYN_ROOT)/syn/hier_report.sh --sources $(1) $(SYN_ROOT)

# ----------------------------------------------------------------------------
# Synthesis and timing
# ----------------------------------------------------------------------------

.PHONY: synth synth-units synth-hier synth-hier-top pnr pnr-unit syn-tools

syn-tools:
	@test -n "$${FLOW_HOME:-}" || { echo "syn: FLOW_HOME is not set" >&2; exit 1; }
	@for tool in yosys openroad sta; do \
	  command -v $$tool > /dev/null || { echo "syn: $$tool not found" >&2; exit 1; }; \
	done

synth: syn-tools
	mkdir -p $(SYN_BUILD)
	$(call SYN_SOURCES,$(UNIT)) > $(SYN_BUILD)/$(call FLOW_NAME,$(UNIT),$(NCV_REDUCE)).sources
	$(call ORFS,$(UNIT),$(NCV_REDUCE)) clean_synth
	$(call ORFS,$(UNIT),$(NCV_REDUCE)) synth
	bash $(SYN_ROOT)/syn/synth_report.sh $(UNIT) $(call FLOW_NAME,$(UNIT),$(NCV_REDUCE)) \
	  $(SYN_ROOT) $(SYN_WORK) '$(call ORFS,$(UNIT),$(NCV_REDUCE))'

# A unit that fails stops nothing, so every unit gets a figure
synth-units: syn-tools
	@failed=""; \
	for unit in $(SYN_UNITS); do \
	  $(MAKE) --no-print-directory synth UNIT=$$unit || failed="$$failed $$unit"; \
	done; \
	for unit in $(SYN_UNITS); do \
	  cat $(SYN_BUILD)/$$unit.synth.txt 2>/dev/null || echo "$$unit: no summary"; \
	done; \
	if [ -n "$$failed" ]; then echo "synth failed:$$failed" >&2; exit 1; fi

# ----------------------------------------------------------------------------
# Hierarchical synthesis of ncv_top
# ----------------------------------------------------------------------------

# Every unit is synthesized on its own, one at a time. The top level is then
# synthesized with the units as black boxes, linked to the unit netlists and
# timed as one netlist, so the paths between units are timed in full.
synth-hier: syn-tools
	@failed=""; \
	for unit in $(SYN_UNITS); do \
	  $(MAKE) --no-print-directory synth UNIT=$$unit || failed="$$failed $$unit"; \
	done; \
	$(MAKE) --no-print-directory synth-hier-top || failed="$$failed ncv_top"; \
	if [ -n "$$failed" ]; then echo "synth-hier failed:$$failed" >&2; exit 1; fi

# Glue, assembly and timing from the unit netlists already in the build folder
synth-hier-top: syn-tools
	$(call ORFS,ncv_top,,$(SYN_UNITS)) clean_synth
	$(call ORFS,ncv_top,,$(SYN_UNITS)) $(SYN_WORK)/results/asap7/ncv_top_glue/base/1_2_yosys.v
	bash $(SYN_ROOT)/syn/hier_report.sh "$(SYN_UNITS)" $(SYN_ROOT) $(SYN_WORK) \
	  '$(call ORFS,ncv_top,,$(SYN_UNITS))'

# ----------------------------------------------------------------------------
# Gate-level simulation
# ----------------------------------------------------------------------------

GATE_BUILD    = $(SYN_BUILD)/gate
GATE_WORK     = $(GATE_BUILD)/$(UNIT)
GATE_NETLIST ?= $(SYN_WORK)/results/asap7/$(UNIT)/base/1_2_yosys.v
GATE_SOURCES ?= $(abspath $(dir $(GATE_NETLIST))../../../../..)/$(UNIT).sources
GATE_SEEDS   ?= $(or $(GATE_SEEDS_$(UNIT)),1 2)
GATE_CELLS    = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*.v)

# Verilator takes the flip-flops from syn/gate/asap7_seq.v, because it runs
# each row of the flow's flip-flop tables as a process of its own that sets
# the output at once, so a flip-flop can take the value its driver took at
# the same clock edge (make gate-seq-order). Icarus keeps the flow's models,
# whose tables carry the unknown states.
GATE_VCELLS   = $(filter-out %_SEQ_RVT_TT_220101.v,$(GATE_CELLS)) $(SYN_ROOT)/syn/gate/asap7_seq.v
GATE_MACROS   = $(addprefix $(SYN_ROOT)/,$(shell cat $(SYN_ROOT)/rtl/ncv_sim_macros.f))
GATE_PACKAGES = $(addprefix $(SYN_ROOT)/,$(filter %_pkg.sv,$(shell cat $(SYN_ROOT)/rtl/ncv.f)))
GATE_COMMIT   = $$(git -C $(SYN_ROOT) log -1 --format=%h -- rtl)$$(git -C $(SYN_ROOT) status \
                --porcelain rtl | grep -q . && echo ' with local changes')

# The netlist ports are flat vectors. A missing pin or a port of another
# width is a warning in Verilator, so the build log is searched for them.
# The model is compiled after Verilator has exited, because Verilator holds
# several GB for a large netlist while the compiler runs.
GATE_VFLAGS   = --assert -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN \
                -Wwarn-PINNOTFOUND -Wwarn-WIDTHTRUNC -Wwarn-WIDTHEXPAND \
                --timescale 1ps/1ps --x-assign unique --x-initial unique
GATE_PORT_ERR = Pin not found|port connection .* expects

# The inline stage of Verilator 5.052 takes time that grows with the square
# of the instances of each cell type. A unit with GATE_SPLIT set is built
# from a copy of its netlist in which every 2,000 instances of a type share
# their own renamed copy of the cell model.
GATE_SPLIT_NETLIST = $(GATE_WORK)/split/netlist.v
GATE_VNETLIST = $(if $(GATE_SPLIT_$(UNIT)),$(GATE_SPLIT_NETLIST) $(GATE_WORK)/split/cells.v,$(GATE_NETLIST))

# Unit testbench settings: folder, top module, files, Verilator options, runs
# separated by ';' ('-' for no argument), the line of a passing run and the
# control outputs that must be known after reset. A field of a struct port
# is named as port:type.field.
GATE_DIR_ncv_ras      := dv/unit/ras
GATE_TB_ncv_ras       := ncv_ras_tb
GATE_FILES_ncv_ras    := ncv_ras_tb.sv ncv_ras_test.cpp
GATE_OPTS_ncv_ras     := --cc --exe -CFLAGS -I$(SYN_ROOT)/sw
GATE_RUNS_ncv_ras     := -
GATE_PASS_ncv_ras     := ^PASS$$
GATE_SEEDS_ncv_ras    := 1 2 3 4
GATE_CONTROL_ncv_ras  := apb_rsp_o:ncv_apb_rsp_t.pready apb_rsp_o:ncv_apb_rsp_t.pslverr \
                         irq_o wdog_limit_o
GATE_XINIT_ncv_ras    := --apb apb_req_i:apb_rsp_o --registers $(SYN_ROOT)/sw/ncv_ras_regs.h

# The wrapper passes Cfg, which the netlist no longer has, so the unit runs
# at the synthesized configuration and Lanes must stay at its default
GATE_DIR_ncv_ialu     := dv/unit/ialu
GATE_TB_ncv_ialu      := ialu_tb
GATE_FILES_ncv_ialu   := ialu_tb.sv ialu_test.cpp
GATE_OPTS_ncv_ialu    := --cc --exe -CFLAGS "-O1 -std=c++17"
GATE_RUNS_ncv_ialu    := 3000;3000 --flush;3000 --poison
GATE_PASS_ncv_ialu    := ^ialu_test.*: PASS$$
GATE_CONTROL_ncv_ialu := alu_beat_ready_o mul_beat_ready_o alu_wr_valid_o mul_wr_valid_o \
                         alu_status_valid_o mul_status_valid_o

GATE_DIR_ncv_perm     := dv/unit/perm
GATE_TB_ncv_perm      := perm_tb
GATE_FILES_ncv_perm   := perm_model_pkg.sv perm_tb.sv
GATE_OPTS_ncv_perm    := --main --exe --timing -CFLAGS "-O1 -std=c++17"
GATE_RUNS_ncv_perm    := +ops=mask +seed=1 +count=2000;+ops=gather +seed=2 +count=2000;\
                         +ops=slide +seed=3 +count=1500;+ops=reduce +seed=4 +count=1500;\
                         +ops=all +seed=5 +count=3000 +flush=10;\
                         +ops=gather +seed=7 +count=1500 +flush=30;\
                         +ops=all +seed=8 +count=1500 +grant=15 +ready=20;\
                         +ops=all +seed=6 +count=2000 +grant=100 +full_rate;\
                         +ops=fred +seed=9 +cases=$(SYN_ROOT)/dv/tests/cases;\
                         +ops=fred +seed=10 +cases=$(SYN_ROOT)/dv/tests/cases +grant=20 +ready=30 +flush=10
GATE_PASS_ncv_perm    := ^perm_tb .* errors=0$$
GATE_CONTROL_ncv_perm := uop_ready_o rd_valid_o wr_valid_o status_valid_o

GATE_DIR_ncv_issue    := dv/unit/issue
GATE_TB_ncv_issue     := tb_issue
GATE_FILES_ncv_issue  := tb_issue.sv
GATE_OPTS_ncv_issue   := --main --exe --timing -CFLAGS -O1
GATE_RUNS_ncv_issue   := +seed=1 +instrs=3000;+seed=2 +instrs=3000;+seed=3 +instrs=3000;\
                         +seed=4 +instrs=3000;+seed=5 +instrs=3000;+seed=6 +instrs=3000;\
                         +seed=11 +instrs=3000 +flush_rate=20 +ready_rate=50;\
                         +seed=12 +instrs=3000 +flush_rate=0 +ready_rate=100 +long_load_rate=0;\
                         $(foreach regs,1 2 8,+seed=13 +instrs=400 +stream_regs=$(regs) +flush_rate=0 \
                         +ready_rate=100 +grant_rate=100 +min_permille=990;)
GATE_PASS_ncv_issue   := ^tb_issue PASSED$$
GATE_CONTROL_ncv_issue := queue_ready_o vrf_rd_valid_o alu_beat_valid_o mul_beat_valid_o \
                          fpu_beat_valid_o perm_valid_o agu_valid_o store_beat_valid_o \
                          stored0_o stored1_o select_valid_o

GATE_DIR_ncv_dispatch     := dv/unit/dispatch
GATE_TB_ncv_dispatch      := ncv_dispatch_tb
GATE_FILES_ncv_dispatch   := ncv_dispatch_tb.sv ncv_dispatch_test.cpp
GATE_OPTS_ncv_dispatch    := --cc --exe -CFLAGS "-O1 -std=c++17"
GATE_RUNS_ncv_dispatch    := -
GATE_PASS_ncv_dispatch    := ^dispatch: pass$$
GATE_CONTROL_ncv_dispatch := dispatch_ready_o uop_valid_o

# The rename and ROB benches ignore the plusargs and draw the random start
# values from the seed of the test, so each run has its own seed
GATE_DIR_ncv_rename       := dv/unit/rename
GATE_TB_ncv_rename        := ncv_rename_tb
GATE_FILES_ncv_rename     := ncv_rename_tb.sv ncv_rename_test.cpp
GATE_OPTS_ncv_rename      := --cc --exe -CFLAGS "-O1 -std=c++17"
GATE_RUNS_ncv_rename      := 1 200000;2 200000;3 200000;4 200000
GATE_PASS_ncv_rename      := ^PASS$$
GATE_SEEDS_ncv_rename     := 1
GATE_CONTROL_ncv_rename   := uop_ready_o rob_alloc_valid_o issue_valid_o preg_alloc_o ckpt_valid_o

GATE_DIR_ncv_rob          := dv/unit/rename
GATE_TB_ncv_rob           := ncv_rob_tb
GATE_FILES_ncv_rob        := ncv_rob_tb.sv ncv_rob_test.cpp
GATE_OPTS_ncv_rob         := --cc --exe -CFLAGS "-O1 -std=c++17"
GATE_RUNS_ncv_rob         := 1 200000;2 200000;3 200000;4 200000
GATE_PASS_ncv_rob         := ^PASS$$
GATE_SEEDS_ncv_rob        := 1
GATE_CONTROL_ncv_rob      := alloc_ready_o tail_id_o cmpl_valid_o commit_o:commit_t.valid \
                             commit_o:commit_t.flush flush_o:flush_t.valid flush_o:flush_t.all

GATE_DIR_ncv_agu          := dv/unit/agu
GATE_TB_ncv_agu           := ncv_agu_tb
GATE_FILES_ncv_agu        := ncv_agu_tb.sv ncv_agu_test.cpp
GATE_OPTS_ncv_agu         := --cc --exe -CFLAGS "-O1 -std=c++17"
GATE_RUNS_ncv_agu         := 1 200000;2 200000;3 200000;4 200000
GATE_PASS_ncv_agu         := ^PASS$$
GATE_CONTROL_ncv_agu      := uop_ready_o rd_valid_o mmu_req_valid_o lsu_req_valid_o row_alloc_valid_o

# The register file has no unit testbench, so only gate-xinit can pass
GATE_CONTROL_ncv_vrf      := init_done_o rd_gnt_o rd_rsp_valid_o wr_ready_o wb_o:vrf_wb_t.valid \
                             ras_event_o:ras_event_t.valid

# The wrapper passes Cfg as for ncv_ialu, so the unit runs at four lanes only
GATE_FPU_CASES            := $(sort $(wildcard $(SYN_ROOT)/dv/tests/cases/fpu_unit_*.txt))
GATE_DIR_ncv_fpu          := dv/unit/fpu
GATE_TB_ncv_fpu           := tb_fpu
GATE_FILES_ncv_fpu        := tb_fpu.sv tb_fpu.cpp
GATE_OPTS_ncv_fpu         := --cc --exe -CFLAGS "-O1 -std=c++17"
GATE_SPLIT_ncv_fpu        := yes
GATE_RUNS_ncv_fpu         := +seed=1 $(GATE_FPU_CASES);+seed=2 +ready=30 +kill=20 $(GATE_FPU_CASES);\
                             +seed=3 +ready=90 +reset_at=300 $(GATE_FPU_CASES);\
                             +seed=4 +ready=70 +kill=2 $(GATE_FPU_CASES)
GATE_PASS_ncv_fpu         := ^[1-9][0-9]* passed, 0 failed$$
GATE_CONTROL_ncv_fpu      := beat_ready_o wr_valid_o status_valid_o

# The testbench reaches into the buffer macros and the watchdog by their RTL
# paths. The copy run on the netlist uses the flat names of the netlist.
GATE_DIR_ncv_mem      := dv/unit/mem
GATE_TB_ncv_mem       := ncv_mem_tb
GATE_FILES_ncv_mem    := $(GATE_BUILD)/ncv_mem/ncv_mem_tb.sv
GATE_PREP_ncv_mem     := python3 $(SYN_ROOT)/syn/gate/mem_tb.py $(SYN_ROOT)/dv/unit/mem/ncv_mem_tb.sv \
                         $(GATE_NETLIST) $(GATE_BUILD)/ncv_mem/ncv_mem_tb.sv
GATE_OPTS_ncv_mem     := --main --exe --timing
GATE_SPLIT_ncv_mem    := yes
GATE_RUNS_ncv_mem     := -
GATE_PASS_ncv_mem     := ^PASS ncv_mem$$
GATE_CONTROL_ncv_mem  := lsu_req_ready_o lsu_rsp_o store_beat_ready_o rd_valid_o wr_valid_o \
                         load_status_valid_o store_status_valid_o \
                         axi_req_o:ncv_axi_req_t.aw_valid axi_req_o:ncv_axi_req_t.w_valid \
                         axi_req_o:ncv_axi_req_t.b_ready axi_req_o:ncv_axi_req_t.ar_valid \
                         axi_req_o:ncv_axi_req_t.r_ready ras_event_o:ras_event_t.valid \
                         quarantined_o mem_idle_o

GATE_TB_FILES = $(foreach file,$(GATE_FILES_$(UNIT)),$(if $(filter /%,$(file)),$(file),$(SYN_ROOT)/$(GATE_DIR_$(UNIT))/$(file)))

.PHONY: gate gate-sim gate-xinit gate-ras gate-netlist

gate-netlist:
	@test -s $(GATE_NETLIST) || { echo "gate: $(GATE_NETLIST) is missing, run make synth UNIT=$(UNIT)" >&2; exit 1; }
	@test -n "$(GATE_CELLS)" || { echo "gate: no ASAP7 cell models below FLOW_HOME" >&2; exit 1; }
	@test -s $(GATE_SOURCES) || { echo "gate: $(GATE_SOURCES) is missing" >&2; exit 1; }
	@mkdir -p $(GATE_WORK)
	@$(call SYN_SOURCES,$(UNIT)) | diff - $(GATE_SOURCES) > $(GATE_WORK)/sources.diff || \
	  { echo "gate: $(UNIT) netlist was synthesized from other RTL" >&2; cat $(GATE_WORK)/sources.diff >&2; exit 1; }
	@echo "gate: $(UNIT) netlist synthesized from the RTL of commit $(GATE_COMMIT)"

# The unit test runs on the netlist from random initial flop values, one run
# per seed, and Icarus checks that reset clears every control output of the
# netlist started with every flop unknown
gate: gate-sim gate-xinit

gate-sim: gate-netlist
	@test -n "$(GATE_TB_$(UNIT))" || { echo "gate: no unit testbench for $(UNIT)" >&2; exit 1; }
	$(GATE_PREP_$(UNIT))
	$(if $(GATE_SPLIT_$(UNIT)),mkdir -p $(GATE_WORK)/split && python3 $(SYN_ROOT)/syn/gate/split_cells.py \
	  --netlist $(GATE_NETLIST) --models $(GATE_VCELLS) --out-netlist $(GATE_SPLIT_NETLIST) \
	  --out-models $(GATE_WORK)/split/cells.v)
	verilator $(GATE_OPTS_$(UNIT)) $(GATE_VFLAGS) --top-module $(GATE_TB_$(UNIT)) \
	  --Mdir $(GATE_WORK)/obj -o Vgate $(GATE_PACKAGES) $(GATE_VNETLIST) $(GATE_VCELLS) \
	  $(GATE_MACROS) $(GATE_TB_FILES) > $(GATE_WORK)/build.log 2>&1 || \
	  { tail -20 $(GATE_WORK)/build.log; exit 1; }
	@! grep -E "$(GATE_PORT_ERR)" $(GATE_WORK)/build.log
	$(MAKE) --no-print-directory -C $(GATE_WORK)/obj -f V$(GATE_TB_$(UNIT)).mk -j $(JOBS) Vgate \
	  >> $(GATE_WORK)/build.log 2>&1 || { tail -20 $(GATE_WORK)/build.log; exit 1; }
	bash $(SYN_ROOT)/syn/gate/gate_run.sh $(GATE_WORK)/obj/Vgate $(GATE_WORK) '$(GATE_PASS_$(UNIT))' \
	  '$(GATE_SEEDS)' '$(GATE_RUNS_$(UNIT))'

gate-xinit: gate-netlist
	python3 $(SYN_ROOT)/syn/gate/xinit_tb.py --top $(UNIT) --netlist $(GATE_NETLIST) \
	  --cells $(GATE_CELLS) --packages $(GATE_PACKAGES) --control $(GATE_CONTROL_$(UNIT)) \
	  $(GATE_XINIT_$(UNIT)) --workdir $(GATE_WORK)/xinit --out $(GATE_WORK)/xinit/gate_xinit_tb.v
	iverilog -g2012 -s gate_xinit_tb -o $(GATE_WORK)/xinit/xinit.vvp $(GATE_WORK)/xinit/gate_xinit_tb.v \
	  $(GATE_NETLIST) $(GATE_CELLS) $(GATE_MACROS) > $(GATE_WORK)/xinit/build.log 2>&1 || \
	  { tail -20 $(GATE_WORK)/xinit/build.log; exit 1; }
	@! grep -i "expects .* bit\|padding\|pruning" $(GATE_WORK)/xinit/build.log
	vvp -n $(GATE_WORK)/xinit/xinit.vvp | tee $(GATE_WORK)/xinit/xinit.log
	@grep -q "^PASS" $(GATE_WORK)/xinit/xinit.log

# The register block also writes and reads back its writable registers
# from unknown state
GATE_WIDTH    = $$(($$(sed -n 's/^ *[a-z]*put \[\([0-9]*\):0\] $(1);/\1/p' $(GATE_NETLIST)) + 1))

gate-ras: UNIT = ncv_ras
gate-ras: gate
	iverilog -g2005 -o $(GATE_WORK)/xinit/ras.vvp \
	  -P ncv_ras_xinit_tb.EventW=$(call GATE_WIDTH,event_i) \
	  -P ncv_ras_xinit_tb.QuarW=$(call GATE_WIDTH,quarantined_i) \
	  -P ncv_ras_xinit_tb.WdogW=$(call GATE_WIDTH,wdog_limit_o) \
	  $(SYN_ROOT)/syn/gate/ncv_ras_xinit_tb.v $(GATE_NETLIST) $(GATE_CELLS) \
	  > $(GATE_WORK)/xinit/ras_build.log 2>&1 || { tail -20 $(GATE_WORK)/xinit/ras_build.log; exit 1; }
	@! grep -i "expects .* bit\|padding\|pruning" $(GATE_WORK)/xinit/ras_build.log
	vvp -n $(GATE_WORK)/xinit/ras.vvp | tee $(GATE_WORK)/xinit/ras.log
	@grep -q "^PASS" $(GATE_WORK)/xinit/ras.log

# Chains of the two flip-flop cells of the netlists, with each chain listed in
# both orders. The models each simulator uses for the gate runs must pass. The
# flow's tables under Verilator are run as well and their verdict is printed,
# but it does not decide the target, because Verilator 5.052 gets them wrong.
SEQ_ORDER_WORK = $(GATE_BUILD)/seq_order
SEQ_ORDER_TB   = $(SYN_ROOT)/syn/gate/seq_order_tb.sv
SEQ_ORDER_FLOW = $(filter %_SEQ_RVT_TT_220101.v,$(GATE_CELLS))
SEQ_ORDER_VFLAGS = --binary --timing -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN \
                   --timescale 1ps/1ps --x-assign unique --x-initial unique --top-module seq_order_tb

.PHONY: gate-seq-order

gate-seq-order:
	@test -n "$(SEQ_ORDER_FLOW)" || { echo "gate: no ASAP7 flip-flop models below FLOW_HOME" >&2; exit 1; }
	mkdir -p $(SEQ_ORDER_WORK)
	verilator $(SEQ_ORDER_VFLAGS) -Mdir $(SEQ_ORDER_WORK)/seq $(SEQ_ORDER_TB) \
	  $(SYN_ROOT)/syn/gate/asap7_seq.v > $(SEQ_ORDER_WORK)/seq_build.log 2>&1 || \
	  { tail -20 $(SEQ_ORDER_WORK)/seq_build.log; exit 1; }
	verilator $(SEQ_ORDER_VFLAGS) -Mdir $(SEQ_ORDER_WORK)/flow $(SEQ_ORDER_TB) \
	  $(SEQ_ORDER_FLOW) > $(SEQ_ORDER_WORK)/flow_build.log 2>&1 || \
	  { tail -20 $(SEQ_ORDER_WORK)/flow_build.log; exit 1; }
	iverilog -g2012 -s seq_order_tb -o $(SEQ_ORDER_WORK)/flow.vvp $(SEQ_ORDER_TB) $(SEQ_ORDER_FLOW) \
	  > $(SEQ_ORDER_WORK)/icarus_build.log 2>&1 || { tail -20 $(SEQ_ORDER_WORK)/icarus_build.log; exit 1; }
	$(SEQ_ORDER_WORK)/seq/Vseq_order_tb +verilator+rand+reset+2 | tee $(SEQ_ORDER_WORK)/seq.log
	$(SEQ_ORDER_WORK)/flow/Vseq_order_tb +verilator+rand+reset+2 | tee $(SEQ_ORDER_WORK)/flow.log
	vvp -n $(SEQ_ORDER_WORK)/flow.vvp | tee $(SEQ_ORDER_WORK)/icarus.log
	@echo "gate-seq-order: Verilator with asap7_seq.v $$(grep -oE '^(PASS|FAIL)' $(SEQ_ORDER_WORK)/seq.log)," \
	  "Verilator with the flow's tables $$(grep -oE '^(PASS|FAIL)' $(SEQ_ORDER_WORK)/flow.log)," \
	  "Icarus with the flow's tables $$(grep -oE '^(PASS|FAIL)' $(SEQ_ORDER_WORK)/icarus.log)"
	@grep -q "^PASS seq_order_tb" $(SEQ_ORDER_WORK)/seq.log
	@grep -q "^PASS seq_order_tb" $(SEQ_ORDER_WORK)/icarus.log

# ----------------------------------------------------------------------------
# Gate-level simulation of ncv_top
# ----------------------------------------------------------------------------

GATE_TOP_NETLIST ?= $(SYN_BUILD)/ncv_top_hier.v
GATE_TOP_SEEDS   ?= 1 2
GATE_TOP_WORK    ?= $(GATE_BUILD)/ncv_top
GATE_TOP_SPLIT    = $(GATE_TOP_WORK)/split
GATE_TOP_LIB      = $(GATE_TOP_WORK)/lib
GATE_TOP_KERNEL  := kernel_unit_stride_add
GATE_TOP_TRACE    = $(BUILD)/spike/$(GATE_TOP_KERNEL)
GATE_TOP_CONTROL := dispatch_ready_o cmpl_valid_o mmu_req_valid_o \
                    axi_req_o:ncv_axi_req_t.aw_valid axi_req_o:ncv_axi_req_t.w_valid \
                    axi_req_o:ncv_axi_req_t.b_ready axi_req_o:ncv_axi_req_t.ar_valid \
                    axi_req_o:ncv_axi_req_t.r_ready apb_rsp_o:ncv_apb_rsp_t.pready \
                    apb_rsp_o:ncv_apb_rsp_t.pslverr ras_irq_o mem_idle_o
GATE_TOP_WRAPPERS = $(foreach unit,$(SYN_UNITS),$(GATE_TOP_LIB)/$(unit)/$(unit).sv)
GATE_TOP_ARCHIVES = $(foreach unit,$(SYN_UNITS),$(GATE_TOP_LIB)/lib$(unit).a)
GATE_TOP_DESIGN   = $(GATE_PACKAGES) $(GATE_TOP_SPLIT)/ncv_top.v $(GATE_TOP_WRAPPERS) \
                    $(GATE_VCELLS) $(GATE_TOP_ARCHIVES)
GATE_TOP_CPP      = $(abspath $(filter %.cpp,$(HARNESS)) $(MODEL_SRC))

.PHONY: gate-top gate-top-netlist gate-top-libs gate-top-sim gate-top-xinit gate-top-rtl

# Verilator holds about 5.7 kB per cell once it has read a netlist, 7.8 GB
# for the linked netlist. Each unit is therefore verilated on its own into a
# library with a wrapper module of the unit's name, as in Verilator's
# hierarchical mode, and the harness is built on the glue and the wrappers.
$(GATE_TOP_SPLIT)/units.txt: $(GATE_TOP_NETLIST)
	python3 $(SYN_ROOT)/syn/gate/split_netlist.py --netlist $< --top ncv_top --outdir $(@D)
	@test "$$(sort $@ | tr '\n' ' ')" = "$$(echo $(sort $(SYN_UNITS)) | tr -s ' ' '\n' | sort | tr '\n' ' ')" || \
	  { echo "gate-top: the units below ncv_top are not $(SYN_UNITS)" >&2; rm -f $@; exit 1; }

# Verilator decides inlining for each instance and counts the instances of
# its module on a list each time, which is quadratic in the cells of one type
# and kept ncv_mem in that step for more than 20 minutes. Cells marked
# no_inline skip that count and are still inlined under --flatten. The model
# of ncv_rob came out the same byte for byte with and without the setting.
GATE_TOP_VLT      = $(SYN_ROOT)/syn/gate/asap7_cells.vlt

# One Verilator run at a time, because the largest unit takes several GB
$(GATE_TOP_LIB)/lib%.a: $(GATE_TOP_SPLIT)/units.txt $(GATE_VCELLS) $(GATE_MACROS) $(GATE_TOP_VLT)
	mkdir -p $(GATE_TOP_LIB)/$*
	verilator --cc --lib-create $* --flatten --stats $(GATE_VFLAGS) --top-module $* \
	  -Mdir $(GATE_TOP_LIB)/$* $(GATE_TOP_VLT) $(GATE_TOP_SPLIT)/$*.v $(GATE_VCELLS) $(GATE_MACROS) \
	  > $(GATE_TOP_LIB)/$*/build.log 2>&1 || \
	  { tail -20 $(GATE_TOP_LIB)/$*/build.log; exit 1; }
	@! grep -E "$(GATE_PORT_ERR)" $(GATE_TOP_LIB)/$*/build.log
	$(MAKE) --no-print-directory -C $(GATE_TOP_LIB)/$* -f V$*.mk -j $(JOBS) lib$*.a \
	  >> $(GATE_TOP_LIB)/$*/build.log 2>&1 || { tail -20 $(GATE_TOP_LIB)/$*/build.log; exit 1; }
	cp $(GATE_TOP_LIB)/$*/lib$*.a $@

gate-top-libs:
	$(MAKE) --no-print-directory -j1 $(GATE_TOP_ARCHIVES)

# The harness is built as for the RTL suite with NCV_GATE defined, which
# leaves out the checker bound to the rename and ROB registers
gate-top-sim: | $(PYTHON)
	mkdir -p $(GATE_TOP_WORK)
	verilator $(VFLAGS) -DNCV_GATE -Wno-SPECIFYIGN -Wwarn-PINNOTFOUND -Wwarn-WIDTHTRUNC \
	  -Wwarn-WIDTHEXPAND --timescale 1ps/1ps --top-module ncv_tb -Mdir $(GATE_TOP_WORK)/obj \
	  -o Vncv_tb $(GATE_TOP_DESIGN) $(GATE_MACROS) $(SYN_ROOT)/dv/harness/ncv_tb.sv $(GATE_TOP_CPP) \
	  > $(GATE_TOP_WORK)/build.log 2>&1 || { tail -20 $(GATE_TOP_WORK)/build.log; exit 1; }
	@! grep -E "$(GATE_PORT_ERR)" $(GATE_TOP_WORK)/build.log
	$(MAKE) --no-print-directory $(GATE_TOP_TRACE).log
	bash $(SYN_ROOT)/syn/gate/gate_run.sh $(GATE_TOP_WORK)/obj/Vncv_tb $(GATE_TOP_WORK) '^PASS spike' \
	  '$(GATE_TOP_SEEDS)' '+test=spike +trace=$(GATE_TOP_TRACE) +seed=1'

# The units of the linked netlist must all come from the RTL of the tree
gate-top-netlist:
	@test -s $(GATE_TOP_NETLIST) || { echo "gate-top: $(GATE_TOP_NETLIST) is missing, run make synth-hier-top" >&2; exit 1; }
	@test -n "$(GATE_CELLS)" || { echo "gate-top: no ASAP7 cell models below FLOW_HOME" >&2; exit 1; }
	@mkdir -p $(GATE_TOP_WORK)
	@for unit in $(SYN_UNITS); do \
	  $(call SYN_SOURCES,$$unit) | diff - $(dir $(GATE_TOP_NETLIST))$$unit.sources > /dev/null || \
	    { echo "gate-top: $$unit netlist was synthesized from other RTL" >&2; exit 1; }; \
	done
	@echo "gate-top: every unit netlist synthesized from the RTL of commit $(GATE_COMMIT)"

gate-top: gate-top-netlist
	$(MAKE) --no-print-directory gate-top-libs
	$(MAKE) --no-print-directory gate-top-sim
	$(MAKE) --no-print-directory gate-top-xinit

# Icarus reads the linked netlist whole, at about 11 kB per cell
gate-top-xinit: gate-top-netlist
	python3 $(SYN_ROOT)/syn/gate/xinit_tb.py --top ncv_top --netlist $(GATE_TOP_NETLIST) \
	  --cells $(GATE_CELLS) --packages $(GATE_PACKAGES) --control $(GATE_TOP_CONTROL) \
	  --apb apb_req_i:apb_rsp_o --registers $(SYN_ROOT)/sw/ncv_ras_regs.h --reset-cycles 8 \
	  --workdir $(GATE_TOP_WORK)/xinit --out $(GATE_TOP_WORK)/xinit/gate_xinit_tb.v
	iverilog -g2012 -s gate_xinit_tb -o $(GATE_TOP_WORK)/xinit/xinit.vvp \
	  $(GATE_TOP_WORK)/xinit/gate_xinit_tb.v $(GATE_TOP_NETLIST) $(GATE_CELLS) $(GATE_MACROS) \
	  > $(GATE_TOP_WORK)/xinit/build.log 2>&1 || { tail -20 $(GATE_TOP_WORK)/xinit/build.log; exit 1; }
	@! grep -i "expects .* bit\|padding\|pruning" $(GATE_TOP_WORK)/xinit/build.log
	vvp -n $(GATE_TOP_WORK)/xinit/xinit.vvp | tee $(GATE_TOP_WORK)/xinit/xinit.log
	@grep -q "^PASS" $(GATE_TOP_WORK)/xinit/xinit.log

# The same harness build and test on the RTL, as a check of the target
gate-top-rtl:
	$(MAKE) --no-print-directory gate-top-sim GATE_TOP_WORK=$(GATE_BUILD)/ncv_top_rtl \
	  GATE_TOP_DESIGN="$(addprefix $(SYN_ROOT)/,$(shell cat $(SYN_ROOT)/rtl/ncv.f))"

# ----------------------------------------------------------------------------
# Equivalence of a unit netlist with the RTL
# ----------------------------------------------------------------------------

EQUIV_WORK   = $(SYN_BUILD)/equiv/$(UNIT)
EQUIV_YOSYS  = NCV_ROOT=$(SYN_ROOT) NCV_EQUIV_UNIT=$(UNIT) yosys -m slang -q
EQUIV_AIGER  = read_rtlil $(1).cut.il; aigmap; opt_clean -purge; write_aiger -symbols -map $(1).map $(1).aig
EQUIV_ABC    = miter $(EQUIV_WORK)/rtl.aig $(EQUIV_WORK)/gate.aig; strash; lcorr; comb; cone -O 0; \
               strash; &get -n; &cec -m -v

.PHONY: equiv

# Flip-flops paired by name become cut points, so the check between them is
# combinational. ABC first merges the flip-flops left unpaired that it proves
# equal to others or constant from the reset state, then treats the rest as
# free inputs, and &cec proves the miter output zero. A flip-flop left free
# can only make the check fail, never pass. When lcorr leaves no flip-flop,
# comb prints an error and ABC goes on with the next command.
equiv: gate-netlist
	mkdir -p $(EQUIV_WORK)
	NCV_EQUIV_SIDE=rtl NCV_EQUIV_OUT=$(EQUIV_WORK)/rtl $(EQUIV_YOSYS) \
	  -l $(EQUIV_WORK)/rtl.log -c $(SYN_ROOT)/syn/equiv.tcl
	NCV_EQUIV_SIDE=gate NCV_EQUIV_OUT=$(EQUIV_WORK)/gate NCV_EQUIV_NETLIST=$(GATE_NETLIST) \
	  $(EQUIV_YOSYS) -l $(EQUIV_WORK)/gate.log -c $(SYN_ROOT)/syn/equiv.tcl
	python3 $(SYN_ROOT)/syn/equiv_cut.py --rtl $(EQUIV_WORK)/rtl.il --gate $(EQUIV_WORK)/gate.il \
	  --rtl-names $(EQUIV_WORK)/rtl.names.il --gate-names $(EQUIV_WORK)/gate.names.il \
	  --out-rtl $(EQUIV_WORK)/rtl.cut.il --out-gate $(EQUIV_WORK)/gate.cut.il \
	  --report $(EQUIV_WORK)/cut.txt
	yosys -q -l $(EQUIV_WORK)/rtl.aiger.log -p "$(call EQUIV_AIGER,$(EQUIV_WORK)/rtl)" > /dev/null
	yosys -q -l $(EQUIV_WORK)/gate.aiger.log -p "$(call EQUIV_AIGER,$(EQUIV_WORK)/gate)" > /dev/null
	@grep -E "^(input|output) " $(EQUIV_WORK)/rtl.map > $(EQUIV_WORK)/rtl.ports
	@grep -E "^(input|output) " $(EQUIV_WORK)/gate.map | diff -q $(EQUIV_WORK)/rtl.ports - > /dev/null || \
	  { echo "equiv: the ports of the two sides differ" >&2; exit 1; }
	yosys-abc -c "$(EQUIV_ABC)" | tee $(EQUIV_WORK)/abc.log
	@grep -q "^Networks are equivalent" $(EQUIV_WORK)/abc.log || \
	  { echo "equiv: $(UNIT) netlist not proved equal to the RTL" >&2; exit 1; }
	@echo "equiv: $(UNIT) netlist equal to the RTL"

# ----------------------------------------------------------------------------
# Layout
# ----------------------------------------------------------------------------

# `make pnr UNIT=ncv_vrf` lays out one unit, plain `make pnr` every unit in turn
PNR_NAMES     = $(if $(filter command line environment,$(origin UNIT)),$(UNIT),$(PNR_UNITS))
PNR_LIST      = $(foreach unit,$(PNR_NAMES),$(or $(PNR_SLICES_$(unit)),$(unit)))

pnr: syn-tools
	@failed=""; \
	for unit in $(PNR_LIST); do \
	  $(MAKE) --no-print-directory pnr-unit PNR_UNIT=$$unit || failed="$$failed $$unit"; \
	done; \
	for unit in $(PNR_LIST); do \
	  cat $(SYN_BUILD)/$$unit.pnr.txt 2>/dev/null || echo "$$unit: no summary"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr failed:$$failed" >&2; exit 1; fi

# The check prints its figures before its verdict, so a failed check still
# leaves a summary. The verdict is read back from the log.
pnr-unit: syn-tools
	$(call ORFS,$(PNR_UNIT),$(PNR_REDUCE_$(PNR_UNIT))) clean_all
	$(call ORFS,$(PNR_UNIT),$(PNR_REDUCE_$(PNR_UNIT))) finish
	@logs=$(call SYN_LOGS,$(PNR_UNIT),$(PNR_REDUCE_$(PNR_UNIT))); \
	$(call ORFS,$(PNR_UNIT),$(PNR_REDUCE_$(PNR_UNIT))) run \
	  RUN_SCRIPT=$(SYN_ROOT)/syn/pnr_check.tcl RUN_LOG_NAME_STEM=pnr_check > /dev/null || true; \
	{ echo "$(PNR_UNIT)  (ASAP7, 2500 ps, routed$(if $(PNR_REDUCE_$(PNR_UNIT)), with $(PNR_REDUCE_$(PNR_UNIT))))"; \
	  grep -E "^(cells|nets|unrouted|drc|die|core|util|macros|WC|BC|pnr_check:) " $$logs/pnr_check.log | sed 's/^/  /'; \
	  echo "  flow $$(bash $(SYN_ROOT)/syn/flow_time.sh $$logs/[1-6]_*.log)"; \
	} | tee $(SYN_BUILD)/$(PNR_UNIT).pnr.txt; \
	grep -qx "pnr_check: PASS" $$logs/pnr_check.log
