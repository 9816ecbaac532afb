# Play-out bound proof, run outside CI. Included from the top Makefile.

PLAYOUT_FORMAL_BUILD := build/formal/playout

.PHONY: formal-playout

# Bounded proof at depth 45 and the cover run that shows its cases are
# reached. Either one failing, or not deciding, fails the target. Sby runs
# from the proof's directory, where its file list is rooted.
formal-playout:
	@mkdir -p $(PLAYOUT_FORMAL_BUILD)
	@status=0; \
	for task in prove cover; do \
	  if (cd formal/playout && TMPDIR=/tmp sby -f -d $(CURDIR)/$(PLAYOUT_FORMAL_BUILD)/$$task \
	       playout_bound.sby $$task) > $(PLAYOUT_FORMAL_BUILD)/$$task.log 2>&1 && \
	     grep -q "DONE (PASS" $(PLAYOUT_FORMAL_BUILD)/$$task.log; then \
	    echo "PASS playout_bound_$$task"; \
	  else \
	    echo "FAIL playout_bound_$$task see $(PLAYOUT_FORMAL_BUILD)/$$task.log"; status=1; \
	  fi; \
	done; \
	exit $$status
