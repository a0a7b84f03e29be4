# Qinling-PSW build targets

SHELL := /bin/bash
export TMPDIR := /tmp
JOBS ?= $(shell nproc)
BUILDS := storage accel

.PHONY: all lint elab test model synth mutants formal coverage clean

all: lint test elab

lint:
	scripts/lint.sh $(BUILDS)

elab:
	scripts/elab.sh $(BUILDS)

test:
	scripts/run_tests.sh

model:
	model/run.sh

synth:
	syn/run_synth.sh $(BUILDS)

mutants:
	python3 scripts/mutants.py run

formal:
	scripts/formal.sh

coverage:
	scripts/coverage.sh

clean:
	rm -rf build
