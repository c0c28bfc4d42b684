# Sigtuna-AE build and check targets

BUILDS ?= 64:16 48:12 32:8
JOBS   ?= $(shell nproc)

# Netlist that make synth writes, read by the gate-level run and the power measurement
NETLIST ?= build/synth/sae_top.v

export TMPDIR := /tmp

.PHONY: ci lint elab format model-test test test-full coverage formal mutants onnx synth gate gate-rtl power activity clean

CI_STAGES := lint elab test formal mutants coverage

ci:
	@for stage in $(CI_STAGES); do \
	  start=$$(date +%s); \
	  $(MAKE) --no-print-directory $$stage || exit 1; \
	  echo "ci: $$stage took $$(( $$(date +%s) - start )) s"; \
	done

lint:
	scripts/lint.sh $(BUILDS)

elab:
	scripts/elab.sh $(BUILDS)

# Verible formatting of rtl/, outside ci
format:
	scripts/format.sh

# Self-test of the reference model, ahead of the runs that take their expected values from it
model-test:
	@mkdir -p build/model
	$(CC) -std=c99 -O2 -Wall -Wextra -Werror -o build/model/sae_model_test dv/model/sae_model_test.c dv/model/sae_model.c
	build/model/sae_model_test

test: model-test
	python3 scripts/run_tests.py --jobs $(JOBS) --coverage

test-full: model-test
	python3 scripts/run_tests.py --jobs $(JOBS) --coverage --full

coverage:
	python3 scripts/coverage.py

formal:
	scripts/formal.sh

mutants:
	python3 scripts/mutants.py run --jobs $(JOBS)

onnx:
	python3 -m pip install --quiet onnx onnxruntime numpy
	python3 dv/onnx/check_network.py

# Synthesis to ASAP7 and sign-off STA, outside ci
SYNTH_DIR   := build/synth
SYNTH_CORES ?= 4
ORFS         = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
               DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(SYNTH_DIR)/flow \
               NUM_CORES=$(SYNTH_CORES)

synth_sta = SAE_CORNER=$(1) SAE_LIBS="$$$(1)_LIB_FILES" SAE_NETLIST=$(SYNTH_DIR)/sae_top.v \
            SAE_TOP=sae_top SAE_SDC=syn/constraints.sdc SAE_REPORTS=$(SYNTH_DIR) \
            sta -no_init -exit syn/sta.tcl > $(SYNTH_DIR)/sta_$(1).log 2>&1 \
            || { tail -20 $(SYNTH_DIR)/sta_$(1).log; exit 1; }

# Reset release on the netlist with buffered reset trees. A failure here
# leaves its reports missing, which the summary reports.
reset_sta = SAE_CORNER=$(1) SAE_LIBS="$$$(1)_LIB_FILES" SAE_NETLIST=$(SYNTH_DIR)/reset_tree.v \
            SAE_TOP=sae_top SAE_SDC=syn/constraints.sdc SAE_REPORTS=$(SYNTH_DIR) \
            sta -no_init -exit syn/reset_sta.tcl > $(SYNTH_DIR)/reset_$(1).log 2>&1 \
            || tail -20 $(SYNTH_DIR)/reset_$(1).log

synth:
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || \
	  { echo "synth: FLOW_HOME does not point to OpenROAD-flow-scripts"; exit 1; }
	@command -v sta > /dev/null || { echo "synth: sta (OpenSTA) not found"; exit 1; }
	@command -v openroad > /dev/null || { echo "synth: openroad not found"; exit 1; }
	@mkdir -p $(SYNTH_DIR) && rm -f $(SYNTH_DIR)/*.rpt $(SYNTH_DIR)/reset_tree.* \
	  && date +%s > $(SYNTH_DIR)/start.txt
	$(ORFS) synth
	cp $(SYNTH_DIR)/flow/results/asap7/sae_top/base/1_2_yosys.v $(SYNTH_DIR)/sae_top.v
	yosys -q -l $(SYNTH_DIR)/elab.log -p "read_slang -f rtl/sae.f --top sae_top \
	  --keep-hierarchy -D SYNTHESIS --ignore-assertions -G CHANNELS=64 -G LATENT=16; \
	  write_rtlil $(SYNTH_DIR)/elab.il"
	$(ORFS) -s print-WC_LIB_FILES print-BC_LIB_FILES print-TECH_LEF print-SC_LEF \
	  | sed 's/: /="/; s/ *$$/"/' > $(SYNTH_DIR)/libs.sh
	. $(SYNTH_DIR)/libs.sh && $(call synth_sta,WC) && $(call synth_sta,BC)
	. $(SYNTH_DIR)/libs.sh && SAE_NETLIST=$(SYNTH_DIR)/sae_top.v SAE_TOP=sae_top \
	  SAE_LIBS="$$WC_LIB_FILES" SAE_LEFS="$$TECH_LEF $$SC_LEF" SAE_UNITS=$(SYNTH_DIR)/units.rpt \
	  SAE_REPORTS=$(SYNTH_DIR) openroad -no_init -exit syn/reset_tree.tcl \
	  > $(SYNTH_DIR)/reset_tree.log 2>&1 || tail -20 $(SYNTH_DIR)/reset_tree.log
	. $(SYNTH_DIR)/libs.sh && $(call reset_sta,WC); $(call reset_sta,BC)
	@echo "synth: run time $$(( $$(date +%s) - $$(cat $(SYNTH_DIR)/start.txt) )) s" | tee $(SYNTH_DIR)/runtime.txt
	. $(SYNTH_DIR)/libs.sh && python3 scripts/synth_report.py --reports $(SYNTH_DIR) \
	  --netlist $(SYNTH_DIR)/sae_top.v --elab $(SYNTH_DIR)/elab.il --top sae_top \
	  --liberty $$WC_LIB_FILES > $(SYNTH_DIR)/summary.md; \
	  status=$$?; cat $(SYNTH_DIR)/summary.md; exit $$status

# Gate-level replay and power, outside ci. GATE_PARALLEL is how many replays run at once.
GATE_PARALLEL ?= 2

gate:
	GATE_PARALLEL=$(GATE_PARALLEL) scripts/gate.sh test $(NETLIST)

gate-rtl:
	scripts/gate.sh rtl

power:
	GATE_PARALLEL=$(GATE_PARALLEL) scripts/gate.sh power $(NETLIST)

# Work counts, gate openings and flop toggles of the three power windows on the RTL
activity:
	python3 scripts/activity.py $(ACTIVITY_ARGS)

clean:
	rm -rf build

.PHONY: pnr
pnr:
	scripts/pnr.sh $(PNR_UNITS)
