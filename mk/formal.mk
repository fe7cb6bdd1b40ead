# formal proofs, one harness and one sby file each under dv/formal

FORMAL_DIR ?= dv/formal
FORMAL_BUILD = $(BUILD)/formal
FORMAL_JOBS = $(shell j=$(JOBS); echo $$(( j < 3 ? j : 3 )))
FORMAL_TIMEOUT ?= 600
FORMAL_PROOFS := $(sort $(patsubst %_formal,%,$(basename $(notdir $(wildcard $(FORMAL_DIR)/*_formal.sby)))))
FORMAL_KNOWN := dv/known_issues.txt

.PHONY: formal

# One line per proof, then the totals. A proof passes only when sby reports PASS. A failure,
# an undecided proof, a time-out, a missing tool or a crash fails it. A failing proof listed in
# the formal section of dv/known_issues.txt does not fail the target, and a listed proof that
# passes does, so that the list stays true.
formal:
	@mkdir -p $(FORMAL_BUILD)
	@rm -f $(FORMAL_BUILD)/*.log $(FORMAL_BUILD)/summary.txt
	@awk '/^\[/ { section = $$0; next } section == "[formal]" && NF >= 2 { print }' \
	  $(wildcard $(FORMAL_KNOWN)) /dev/null >$(FORMAL_BUILD)/known.txt
	@printf '%s\n' $(FORMAL_PROOFS) | \
	  xargs -P $(FORMAL_JOBS) -I {} sh -c 'name=$$0; sby=$(FORMAL_DIR)/$${name}_formal.sby; \
	    log=$(FORMAL_BUILD)/$$name.log; work=$(FORMAL_BUILD)/$$name; rm -rf $$work; \
	    start=$$(date +%s); \
	    timeout $(FORMAL_TIMEOUT) sby -f -d $$work $$sby >$$log 2>&1; \
	    seconds=$$(( $$(date +%s) - start )); \
	    status=$$(cut -d " " -f 1 $$work/status 2>/dev/null); \
	    [ -n "$$status" ] || status=ERROR; \
	    engine=$$(awk "/^\\[/ { s = \$$0; next } s == \"[engines]\" && NF { print; exit }" $$sby 2>/dev/null); \
	    mode=$$(awk "\$$1 == \"mode\" { print \$$2; exit }" $$sby 2>/dev/null); \
	    depth=$$(awk "\$$1 == \"depth\" { print \$$2; exit }" $$sby 2>/dev/null); \
	    if [ "$$mode" = bmc ]; then reach="bounded, depth $$depth"; else reach=unbounded; fi; \
	    known=$$(grep -m 1 "^$$name " $(FORMAL_BUILD)/known.txt); \
	    if [ "$$status" = PASS ]; then \
	      if [ -n "$$known" ]; then echo "fixed, remove from known issues: $$name"; \
	      else echo "PASS $$name $$reach ($$engine, $$seconds s)"; fi; \
	    elif [ -n "$$known" ]; then \
	      echo "known issue: $$name: $${known#$$name } ($$status, log $$log)"; \
	    else case $$status in \
	        FAIL) word=FAIL; what="counterexample";; \
	        UNKNOWN) word=UNKNOWN; what="undecided";; \
	        *) word=FAIL; what=$$status;; \
	      esac; \
	      echo "$$word $$name: $$what ($$engine, $$seconds s, log $$log)"; \
	      grep -h "failed assertion\|ERROR" $$log | head -n 3 | sed "s/^/  /"; fi' {} | \
	  tee $(FORMAL_BUILD)/summary.txt
	@pass=$$(grep -c '^PASS\|^fixed, remove' $(FORMAL_BUILD)/summary.txt); \
	  fail=$$(grep -c '^FAIL\|^UNKNOWN' $(FORMAL_BUILD)/summary.txt); \
	  known=$$(grep -c '^known issue:' $(FORMAL_BUILD)/summary.txt); \
	  fixed=$$(grep -c '^fixed, remove' $(FORMAL_BUILD)/summary.txt); \
	  total=$$(echo $(FORMAL_PROOFS) | wc -w); \
	  [ $$((pass + fail + known)) -eq $$total ] || { echo "$$total proofs, some without a result line"; \
	    fail=$$((total - pass - known)); }; \
	  echo "$$known known issues failed, $$fixed listed proofs passed"; \
	  echo "$$pass passed, $$fail failed"; test $$fail -eq 0 && test $$fixed -eq 0 && test $$total -gt 0
