# Inyoite-DCOH build and test targets.
SHELL := /bin/bash
export TMPDIR ?= /tmp

.PHONY: all lint test elab rumur model coverage formal mutants synth pnr gls xreset clean

all: lint test elab

lint:
	scripts/lint.sh

elab:
	scripts/elab.sh

include dv/dv.mk
include dv/model/model.mk

test: obj/iny_sim
	scripts/test.sh

rumur model:
	model/run_models.sh

synth:
	scripts/synth.sh

mutants:
	scripts/mutants.sh

coverage:
	scripts/coverage.sh

formal:
	scripts/formal.sh

pnr:
	scripts/pnr.sh

gls:
	scripts/gls.sh

xreset:
	scripts/xreset.sh

clean:
	rm -rf obj
