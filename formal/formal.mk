FORMAL_PROOFS := icb sf icb_home seq icb_reach sf_reach sf_sweep credit group_pick group_swing rr_pick wrr_arb rr_arb
# proofs that fail on a known issue, reported without failing the target
FORMAL_KNOWN :=

FORMAL_OUT = $(abspath $(BUILD))/formal

# sby takes the paths of its file lists from the folder it runs in
formal-%:
	@rm -rf $(FORMAL_OUT)/$* $(FORMAL_OUT)/$*.log
	@mkdir -p $(FORMAL_OUT)/$*
	@start=$$(date +%s); \
	cd formal && sby -j 1 -f $*.sby --prefix $(FORMAL_OUT)/$*/$* > $(FORMAL_OUT)/$*.log 2>&1; \
	code=$$?; \
	grep -h -E "summary: engine.*returned|DONE|failed assertion" $(FORMAL_OUT)/$*.log | sed 's/.*formal\///; s/\]//'; \
	echo "$*: exit $$code in $$(( $$(date +%s) - start )) s"; \
	if [ "$(filter $*,$(FORMAL_KNOWN))" = "$*" ]; then \
	  case $$code in \
	    0) echo "$*: unexpected pass (known issue)" ;; \
	    2) echo "$*: fail (known issue)" ;; \
	    *) exit 1 ;; \
	  esac; \
	else \
	  test $$code -eq 0; \
	fi
