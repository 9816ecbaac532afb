# Egress sequence proof. Included from the top Makefile.

EGRESS_FORMAL_BUILD := build/egress/formal

.PHONY: formal-egress

# Unbounded proof by one-step induction and the cover run that shows the
# property is reached. Either one failing, or not deciding, fails the target.
# Sby runs from the proof's directory, where its file list is rooted.
$(EGRESS_FORMAL_BUILD)/%.result: FORCE
	@mkdir -p $(@D)
	@log=$(@D)/$*.log; start=$$(date +%s); \
	if (cd formal/egress && TMPDIR=/tmp sby -f -d $(CURDIR)/$(@D)/$* egress_seq.sby $*) \
	     > $$log 2>&1 && grep -q "DONE (PASS" $$log; then \
	  echo "PASS egress_seq_$* $$(( $$(date +%s) - start )) s" > $@; \
	else \
	  echo "FAIL egress_seq_$* see $$log" > $@; \
	fi

formal-egress: $(EGRESS_FORMAL_BUILD)/prove.result $(EGRESS_FORMAL_BUILD)/cover.result
	@cat $^; ! grep -q '^FAIL ' $^

FORMAL_TARGETS += formal-egress
