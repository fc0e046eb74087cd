# Penstemon-TLB build and verification targets

FULL_F := rtl/pst_full.f
LAYOUT_PARAMS := -GNUM_CORES=2 -GNUM_SLICES=2
BUILD := build

.PHONY: all ci lint test elab model formal synth pnr mutants mutants-all coverage netlist-test netlist-reset clean

all: ci

# Every CI target side by side, with one coverage-instrumented test run
ci:
	scripts/ci.sh

lint:
	scripts/lint.sh

test:
	scripts/run_tests.sh $(FILTER)

elab:
	scripts/elab.sh

model:
	model/run.sh

formal:
	scripts/formal.sh

synth:
	syn/synth.sh layout

pnr:
	syn/pnr.sh

# Gate-level checks of the layout build, outside CI
netlist-test:
	syn/netlist.sh test

netlist-reset:
	syn/netlist.sh reset

# CI runs the 30 drawn rows, so that the two-core run stays within its time; mutants-all runs the
# whole table
MUTANTS_CI_ROWS := 1-30

mutants:
	python3 scripts/mutants.py run --rows $(MUTANTS_CI_ROWS) --known dv/mutants_survivors.txt

mutants-all:
	python3 scripts/mutants.py run --known dv/mutants_survivors.txt

coverage:
	scripts/coverage.sh $(FILTER)

clean:
	rm -rf $(BUILD)
