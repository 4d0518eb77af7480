# mkv_usbdev build: lint, elaboration, simulation tests.
SHELL   := /bin/bash
.SHELLFLAGS := -o pipefail -c
NPROC   ?= $(shell nproc)
BUILD   ?= build
CONFIGS := composite single
VERILATOR ?= verilator
VFLAGS_SIM := --binary --timing --assert -j $(NPROC) -Wno-fatal -Wno-lint -Wno-style \
              --x-assign unique --x-initial unique
export TMPDIR := /tmp

all: lint test elab

# ---------------------------------------------------------------------------
# lint: Verilator -Wall and slang on each shipped configuration
# ---------------------------------------------------------------------------
lint: $(addprefix lint-,$(CONFIGS))

$(addprefix lint-,$(CONFIGS)): lint-%:
	$(VERILATOR) --lint-only -Wall syn/lint_waivers.vlt -f rtl/mkv_usbdev_$*.f \
	  dv/models/fakeregfile_128x64.sv --top-module mkv_usbdev_$*
	slang --quiet -Wextra -Werror --top mkv_usbdev_$* -f rtl/mkv_usbdev_$*.f dv/models/fakeregfile_128x64.sv

# ---------------------------------------------------------------------------
# elab: Yosys reads the whole design; no latch outside mkv_clk_gate, no loop,
# no undriven or multiply driven net
# ---------------------------------------------------------------------------
elab: $(addprefix elab-,$(CONFIGS))

$(addprefix elab-,$(CONFIGS)): elab-%:
	@mkdir -p $(BUILD)/elab_$*
	CFG=$* yosys -q -l $(BUILD)/elab_$*/yosys.log -c syn/elab.tcl

# ---------------------------------------------------------------------------
# test: unit benches and top-level benches on both configurations.
# A run is <build dir>:<bench dir>:<top module>:<test list>:<defines>.
# ---------------------------------------------------------------------------
RUNS := tb_pkt:pkt:tb_pkt:tests.txt: \
        tb_pbuf:pbuf:tb_pbuf:tests.txt: \
        tb_dma_composite:dma:tb_dma:tests.txt: \
        tb_dma_single:dma:tb_dma:tests_single.txt:+define+MKV_CFG_SINGLE \
        tb_top_composite:tb:tb_top:tests_composite.txt: \
        tb_top_single:tb:tb_top:tests_single.txt:+define+MKV_CFG_SINGLE
run_field = $(word $(2),$(subst :, ,$(filter $(1):%,$(RUNS))))
RUN_NAMES := $(foreach r,$(RUNS),$(firstword $(subst :, ,$(r))))

test:
	$(MAKE) --no-print-directory -j$(NPROC) $(addprefix run-,$(RUN_NAMES))
	@cat $(addprefix $(BUILD)/,$(addsuffix .results,$(RUN_NAMES))) | grep -E '^summary'

$(addprefix $(BUILD)/,$(addsuffix /sim,$(RUN_NAMES))): $(BUILD)/%/sim: FORCE
	@mkdir -p $(BUILD)
	$(VERILATOR) $(VFLAGS_SIM) $(call run_field,$*,5) -f dv/$(call run_field,$*,2)/$(call run_field,$*,3).f \
	  --top-module $(call run_field,$*,3) -o sim -Mdir $(BUILD)/$* >$(BUILD)/$*.build.log 2>&1 \
	  || { tail -n 40 $(BUILD)/$*.build.log; exit 1; }

$(addprefix run-,$(RUN_NAMES)): run-%: $(BUILD)/%/sim
	dv/run_tests.sh $< dv/$(call run_field,$*,2)/$(call run_field,$*,4) $(BUILD)/logs/$* | tee $(BUILD)/$*.results

# Main top-level simulation: one bulk OUT and one bulk IN end to end.
sim: $(BUILD)/tb_top_composite/sim
	$< +test=bulk_smoke +seed=1 +verilator+rand+reset+2 +verilator+seed+1

# Synthesis (OpenROAD flow, ASAP7) and slow-corner STA of the composite configuration; not in CI.
synth:
	syn/synth.sh $(BUILD)/synth

FORCE:

clean:
	rm -rf $(BUILD)

.PHONY: all lint elab test sim synth clean FORCE $(addprefix lint-,$(CONFIGS)) $(addprefix elab-,$(CONFIGS)) \
        $(addprefix run-,$(RUN_NAMES))

# ---------------------------------------------------------------------------
# mutants: the one-line faults of dv/mutants/mutants.csv, each applied to a copy of
# rtl/ and dv/ under $(BUILD)/mutants/ and run against its test (doc/mutants.rst)
# ---------------------------------------------------------------------------
mutants:
	NPROC=$(NPROC) BUILD=$(BUILD) dv/mutants/run_mutants.py

.PHONY: mutants
