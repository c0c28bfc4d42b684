# Sigtuna-AE build and check targets

BUILDS ?= 64:16 48:12 32:8
JOBS   ?= $(shell nproc)

# Netlist that make synth writes, read by the gate-level run and the power measurement
NETLIST ?= build/synth/sae_top.v

export TMPDIR := /tmp

.PHONY: ci lint elab test test-full formal mutants onnx gate power clean

ci: lint elab test formal mutants

lint:
	scripts/lint.sh $(BUILDS)

elab:
	scripts/elab.sh $(BUILDS)

test:
	python3 scripts/run_tests.py --jobs $(JOBS)

test-full:
	python3 scripts/run_tests.py --jobs $(JOBS) --full

formal:
	scripts/formal.sh

mutants:
	python3 scripts/mutants.py run --jobs $(JOBS)

onnx:
	python3 -m pip install --quiet onnx onnxruntime numpy
	python3 dv/onnx/check_network.py

gate:
	scripts/gate.sh test $(NETLIST)

power:
	scripts/gate.sh power $(NETLIST)

clean:
	rm -rf build
