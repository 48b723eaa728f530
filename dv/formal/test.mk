# Formal proofs with SymbiYosys

SBY ?= sby
FORMAL_DIR := $(BUILD_DIR)/formal
FORMAL_JOBS ?= $(shell nproc)

# Each proof is a script with an optional task
FORMAL_PROOFS := fifo-flops fifo-ram rpt hint wake pwr burst burst-lead ctx aligned-full aligned-pnr
FORMAL_SBY_fifo-flops := dv/formal/fifo.sby flops
FORMAL_SBY_fifo-ram := dv/formal/fifo.sby ram
FORMAL_SBY_rpt := dv/formal/rpt.sby
FORMAL_SBY_hint := dv/formal/hint.sby
FORMAL_SBY_wake := dv/formal/wake.sby
FORMAL_SBY_pwr := dv/formal/pwr.sby
FORMAL_SBY_burst := dv/formal/burst.sby dynamic
FORMAL_SBY_burst-lead := dv/formal/burst.sby lead
FORMAL_SBY_ctx := dv/formal/ctx.sby
FORMAL_SBY_aligned-full := dv/formal/aligned.sby full
FORMAL_SBY_aligned-pnr := dv/formal/aligned.sby pnr

FORMAL_TARGETS += formal-proofs

.PHONY: formal-proofs $(addprefix formal-,$(FORMAL_PROOFS))

# Run the proofs side by side, then list every result and fail on any that did not pass
formal-proofs:
	@$(call require_tool,$(SBY))
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(addprefix $(FORMAL_DIR)/,$(addsuffix .result,$(FORMAL_PROOFS)))
	@echo "formal: running $(words $(FORMAL_PROOFS)) proofs, $(FORMAL_JOBS) at a time"
	@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(addprefix formal-,$(FORMAL_PROOFS)) || true
	@failed=0; for proof in $(FORMAL_PROOFS); do \
	  if [ -f $(FORMAL_DIR)/$$proof.result ]; then line=$$(cat $(FORMAL_DIR)/$$proof.result); \
	  else line="$$proof NOT RUN"; fi; \
	  echo "formal: $$line"; \
	  case "$$line" in *" PASS "*) ;; *) failed=$$((failed + 1)) ;; esac; \
	done; \
	if [ $$failed -ne 0 ]; then echo "formal: $$failed of $(words $(FORMAL_PROOFS)) proofs did not pass" >&2; exit 1; fi; \
	echo "formal: $(words $(FORMAL_PROOFS)) proofs passed, 0 failed"

# Run one proof and keep its status line, with the wall time in seconds
$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@test -n "$(FORMAL_SBY_$*)" || { echo "error: no script for the proof $*" >&2; exit 1; }
	@mkdir -p $(FORMAL_DIR)
	@echo "formal: $* started"
	@start=$$(date +%s); \
	$(SBY) -f -d $(FORMAL_DIR)/$* $(FORMAL_SBY_$*) > $(FORMAL_DIR)/$*.log 2>&1; \
	status=$$?; seconds=$$(( $$(date +%s) - start )); \
	result=$$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' $(FORMAL_DIR)/$*.log | tail -n 1); \
	if [ $$status -ne 0 ] || [ "$$result" != "PASS" ]; then result="FAIL($${result:-no status})"; fi; \
	echo "$* $$result $${seconds} s, $(FORMAL_DIR)/$*.log" > $(FORMAL_DIR)/$*.result; \
	echo "formal: $* $$result in $${seconds} s"; \
	test "$$result" = "PASS"
