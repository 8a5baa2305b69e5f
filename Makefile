# Yola-SMT engine and load-store unit

SHELL := /bin/bash
COVERAGE_MIN ?= 90
COVERAGE_ENFORCE ?= 1
GATE_SYNTH ?= build/syn/engine

.PHONY: all lint elab formal mutants test test-unit test-top test-lsu coverage coverage-unit \
	coverage-top coverage-lsu coverage-report model clean gate gate-sim gate-x gate-groups

all: lint elab test

lint elab formal mutants:
	bash scripts/$@.sh

test: test-unit test-top test-lsu

test-unit:
	bash scripts/unit.sh

test-top:
	bash dv/scripts/run_top.sh

test-lsu:
	bash dv/lsu/run.sh

# Run every suite with coverage and the report, even when one fails
coverage:
	status=0; for target in coverage-unit coverage-top coverage-lsu coverage-report; do $(MAKE) $$target || status=1; done; \
	exit $$status

coverage-unit:
	rm -f build/coverage/data/unit_*.dat
	YSMT_COVERAGE=1 bash scripts/unit.sh

coverage-top:
	rm -f build/coverage/data/top_*.dat
	YSMT_COVERAGE=1 bash dv/scripts/run_top.sh

coverage-lsu:
	rm -f build/coverage/data/lsu_*.dat
	YSMT_COVERAGE=1 bash dv/lsu/run.sh

coverage-report:
	COVERAGE_MIN=$(COVERAGE_MIN) COVERAGE_ENFORCE=$(COVERAGE_ENFORCE) python3 dv/coverage/report.py

model:
	bash model/run.sh

clean:
	rm -rf build

# Check the netlist of a synthesis run, outside CI
gate: gate-sim gate-x

gate-sim gate-x gate-groups:
	GATE_SYNTH=$(GATE_SYNTH) bash dv/gate/$(subst -,_,$@).sh

include syn/Makefile.inc
