# Play-out bound proof. Included from the top Makefile.

PLAYOUT_FORMAL_BUILD := build/formal/playout

.PHONY: formal-playout

# Unbounded proof by k-induction and the cover run that shows its cases are
# reached. Either one failing, or not deciding, fails the target. Sby runs
# from the proof's directory, where its file list is rooted.
$(PLAYOUT_FORMAL_BUILD)/%.result: FORCE
	@mkdir -p $(@D)
	@log=$(@D)/$*.log; start=$$(date +%s); \
	if (cd formal/playout && TMPDIR=/tmp sby -f -d $(CURDIR)/$(@D)/$* playout_bound.sby $*) \
	     > $$log 2>&1 && grep -q "DONE (PASS" $$log; then \
	  echo "PASS playout_bound_$* $$(( $$(date +%s) - start )) s" > $@; \
	else \
	  echo "FAIL playout_bound_$* see $$log" > $@; \
	fi

formal-playout: $(PLAYOUT_FORMAL_BUILD)/prove.result $(PLAYOUT_FORMAL_BUILD)/cover.result
	@cat $^; ! grep -q '^FAIL ' $^

FORMAL_TARGETS += formal-playout
