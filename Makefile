# Yola-SMT engine

SHELL := /bin/bash

.PHONY: all lint elab test test-unit test-top coverage coverage-unit coverage-top coverage-report \
	mutants model formal clean

COVERAGE_MIN ?= 90
COVERAGE_ENFORCE ?= 1

all: lint elab test

lint:
	bash scripts/lint.sh

elab:
	bash scripts/elab.sh

test: test-unit test-top

test-unit:
	bash scripts/unit.sh

test-top:
	bash dv/scripts/run_top.sh

COVERAGE_ENV = COVERAGE_MIN=$(COVERAGE_MIN) COVERAGE_ENFORCE=$(COVERAGE_ENFORCE)

coverage:
	$(COVERAGE_ENV) bash scripts/coverage.sh all

coverage-unit:
	bash scripts/coverage.sh unit

coverage-top:
	bash scripts/coverage.sh top

coverage-report:
	$(COVERAGE_ENV) bash scripts/coverage.sh report

mutants:
	bash scripts/mutants.sh

model:
	bash model/run.sh

formal:
	bash scripts/formal.sh

clean:
	rm -rf build

include syn/Makefile.inc

# Gate-level checks of a synthesis run, outside CI
GATE_SYNTH ?= build/syn/engine

.PHONY: gate gate-sim gate-x

gate: gate-sim gate-x

gate-sim:
	GATE_SYNTH=$(GATE_SYNTH) bash dv/gate/gate_sim.sh

gate-x:
	GATE_SYNTH=$(GATE_SYNTH) bash dv/gate/gate_x.sh
