# Yola-SMT engine

SHELL := /bin/bash

.PHONY: all lint elab test test-unit test-top mutants model clean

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

mutants:
	bash scripts/mutants.sh

model:
	bash model/run.sh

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
