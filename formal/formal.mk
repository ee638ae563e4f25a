# ============================================================================
# formal.mk
# SymbiYosys proofs and random runs of the proof wrappers
# ============================================================================

FORMAL_BUILD := $(BUILD)/formal
FORMAL_SIMS  := rd wr

# ----------------------------------------------------------------------------
# Proofs
# ----------------------------------------------------------------------------

# Every .sby in formal/ is run, and any result other than PASS fails
.PHONY: formal
formal:
	formal/run_proofs.sh $(CURDIR)/$(FORMAL_BUILD)

# ----------------------------------------------------------------------------
# Concurrent forms in Verilator
# ----------------------------------------------------------------------------

# The wrappers are built without FORMAL, so their concurrent assertions run
.PHONY: formal-sim
formal-sim: $(foreach unit,$(FORMAL_SIMS),formal-sim-$(unit)) formal-sim-rename

.PHONY: formal-sim-rename
formal-sim-rename:
	mkdir -p $(FORMAL_BUILD)/sim
	verilator --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
	  --top-module ncv_rename_formal_tb -Mdir $(FORMAL_BUILD)/sim/rename -o Vtb \
	  rtl/ncv_pkg.sv rtl/ncv_rename_freelist.sv rtl/ncv_rename.sv formal/ncv_rename_formal.sv \
	  formal/ncv_rename_formal_tb.sv > $(FORMAL_BUILD)/sim/rename.build.log
	$(FORMAL_BUILD)/sim/rename/Vtb

.PHONY: formal-sim-%
formal-sim-%:
	mkdir -p $(FORMAL_BUILD)/sim
	verilator --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
	  -DNCV_FORMAL_PROGRESS --top-module ncv_mem_$*_ids_formal_tb \
	  -Mdir $(FORMAL_BUILD)/sim/$* -o Vtb \
	  rtl/ncv_pkg.sv rtl/ncv_mem_$*_ids.sv formal/ncv_mem_$*_ids_formal.sv \
	  formal/ncv_mem_$*_ids_formal_tb.sv > $(FORMAL_BUILD)/sim/$*.build.log
	$(FORMAL_BUILD)/sim/$*/Vtb
