# Yola-SMT engine

SHELL := /bin/bash

.PHONY: all lint elab test test-unit test-top mutants model formal clean

MUTANTS_SET ?= all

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
	MUTANTS_SET=$(MUTANTS_SET) bash scripts/mutants.sh

model:
	bash model/run.sh

formal:
	bash scripts/formal.sh

clean:
	rm -rf build

include syn/Makefile.inc
