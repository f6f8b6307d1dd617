BUILDS   := full reduced one_thread no_fp no_load_spec
OUT      := build
LINT_OUT := $(OUT)/lint

.PHONY: all lint test elab model mutants synth clean $(addprefix elab-,$(BUILDS))
all: lint test elab

lint:
	@mkdir -p $(LINT_OUT)
	@set -e; for b in $(BUILDS); do \
	  echo "verilator -Wall $$b"; \
	  verilator --lint-only -Wall -f rtl/wb_$$b.f --top-module wb_top; \
	  echo "slang $$b"; \
	  slang -q -f rtl/wb_$$b.f --top wb_top; \
	done
	@echo "lint: clean"

test:
	scripts/run_tests.sh $(OUT)/test

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@scripts/elab.sh $* $(OUT)/elab

model:
	model/run.sh $(OUT)/model

mutants:
	scripts/mutants.sh run $(OUT)/mutants

clean:
	rm -rf $(OUT)
