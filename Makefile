# Qinling-PSW build targets

SHELL := /bin/bash
export TMPDIR := /tmp
export JOBS ?= $(shell nproc)
BUILDS := storage accel

# Cache C++ objects inside the clone, so that testbench rebuilds and mutants share them
export OBJCACHE ?= $(if $(shell command -v ccache),ccache)
export CCACHE_DIR ?= $(CURDIR)/build/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_NOHASHDIR := 1
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime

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

.PHONY: pnr gls

pnr:
	syn/run_pnr.sh $(PNR_UNITS)

gls:
	scripts/gls.sh $(BUILDS)
