# Sigtuna-AE build and check targets

BUILDS ?= 64:16 48:12 32:8
JOBS   ?= $(shell nproc)

export TMPDIR := /tmp

.PHONY: ci lint elab test test-full formal mutants onnx clean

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

clean:
	rm -rf build

.PHONY: pnr
pnr:
	scripts/pnr.sh $(PNR_UNITS)
