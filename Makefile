# Sigtuna-AE build and check targets

BUILDS ?= 64:16 48:12 32:8
JOBS   ?= $(shell nproc)

export TMPDIR := /tmp

.PHONY: ci lint elab test test-full coverage formal mutants onnx clean

ci: lint elab test formal mutants coverage

lint:
	scripts/lint.sh $(BUILDS)

elab:
	scripts/elab.sh $(BUILDS)

test:
	python3 scripts/run_tests.py --jobs $(JOBS) --coverage

test-full:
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

clean:
	rm -rf build
