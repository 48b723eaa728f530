# Mutant runs over the table of deliberate test bugs

MUTANT_ARGS ?=
MUTANT_DRAW_ARGS ?=
MUTANT_TOP_TEST ?=
MUTANT_EQY ?=
MUTANT_GOLD ?=
MUTANT_EQY_JOBS ?= 2

MUTANT_TARGETS += mutants-run

.PHONY: mutants-run mutants-draw mutants-prune mutants-top-test mutants-equivalence

# Apply each row to a copy of the RTL under build/mutants and run its test target, the rows
# taking job slots of make
mutants-run:
	@echo "mutants: running the rows of dv/mutants/mutants.tsv $(MUTANT_ARGS)"
	+$(PYTHON) scripts/mutants.py run $(MUTANT_ARGS)

# Append rows for units with fewer than three, or only for those of MUTANT_DRAW_ARGS="--units ..."
mutants-draw:
	$(PYTHON) scripts/mutants.py draw $(MUTANT_DRAW_ARGS)

# Drop rows whose last run did not build or whose line is gone
mutants-prune:
	$(PYTHON) scripts/mutants.py prune

# Run one top-level test of make test with its continuous integration scale, on the harness
# that make test runs it on (MUTANT_TOP_HARNESS=two for the two-port harness)
MUTANT_TOP_HARNESS ?= four
MUTANT_TOP_BIN = $(if $(filter two,$(MUTANT_TOP_HARNESS)),$(TOP_TB_TWO_BIN),$(TOP_TB_BIN))

mutants-top-test:
	@entry="$(filter $(MUTANT_TOP_TEST) $(MUTANT_TOP_TEST):%,$(TOP_TB_CI))"; \
	if [ -z "$(MUTANT_TOP_TEST)" ] || [ -z "$$entry" ]; then \
	  echo "error: '$(MUTANT_TOP_TEST)' is not a top-level test of make test" >&2; exit 1; fi; \
	case "$(MUTANT_TOP_HARNESS)" in \
	  two) test -n "$(filter $(MUTANT_TOP_TEST),$(TOP_TB_TWO))" || { \
	    echo "error: make test does not run '$(MUTANT_TOP_TEST)' on the two-port harness" >&2; exit 1; } ;; \
	  four) test -z "$(filter $(MUTANT_TOP_TEST),$(TOP_TB_TWO))" || { \
	    echo "error: make test runs '$(MUTANT_TOP_TEST)' on the two-port harness, so its row takes test-top-two:$(MUTANT_TOP_TEST)" >&2; exit 1; } ;; \
	  *) echo "error: '$(MUTANT_TOP_HARNESS)' is not a harness of the mutant runs" >&2; exit 1 ;; \
	esac; \
	test -x $(MUTANT_TOP_BIN) || { echo "error: $(MUTANT_TOP_BIN) is not built" >&2; exit 1; }; \
	echo "mutants: top-level test $$entry on $(MUTANT_TOP_BIN)"; \
	$(MUTANT_TOP_BIN) $$entry

# Prove a mutant copy equivalent to the unchanged RTL in MUTANT_GOLD
mutants-equivalence:
	@test -f "$(MUTANT_EQY)" || { echo "error: no equivalence script '$(MUTANT_EQY)'" >&2; exit 1; }
	@test -d "$(MUTANT_GOLD)/rtl" || { echo "error: MUTANT_GOLD does not name a tree with rtl" >&2; exit 1; }
	@$(call require_tool,eqy)
	@mkdir -p $(BUILD_DIR)/eqy
	@echo "mutants: eqy $(MUTANT_EQY) against $(MUTANT_GOLD)"
	@sed -e 's|@GOLD@|$(abspath $(MUTANT_GOLD))|g' -e 's|@GATE@|$(CURDIR)|g' $(MUTANT_EQY) > $(BUILD_DIR)/eqy/proof.eqy
	eqy -j $(MUTANT_EQY_JOBS) -f -d $(BUILD_DIR)/eqy/proof $(BUILD_DIR)/eqy/proof.eqy > $(BUILD_DIR)/eqy/proof.log 2>&1 \
	  || { tail -n 30 $(BUILD_DIR)/eqy/proof.log; exit 1; }
	@grep -q "Successfully proved designs equivalent" $(BUILD_DIR)/eqy/proof.log \
	  || { tail -n 30 $(BUILD_DIR)/eqy/proof.log; echo "error: eqy did not prove equivalence" >&2; exit 1; }
	@echo "mutants: equivalence proved"
