MODEL_DIR := build/model
MODEL_CC := cc -O2 -mcx16
MODEL_LIMIT := 300

.PHONY: model model-acknak model-failover model-failover_twice model-failover_thrice model-failover_fault

model: model-acknak model-failover model-failover_twice model-failover_thrice model-failover_fault

# the failover model with two DL-downs and two returns, on the short program
$(MODEL_DIR)/failover_twice.m: model/failover.m
	@mkdir -p $(MODEL_DIR)
	sed -e 's/^  DOWNS: 1;/  DOWNS: 2;/' -e 's/^  RETURNS: 1;/  RETURNS: 2;/' \
	  -e 's/^  PROGRAM: 0;/  PROGRAM: 1;/' $< > $@
	grep -q '^  DOWNS: 2;' $@ && grep -q '^  RETURNS: 2;' $@ && grep -q '^  PROGRAM: 1;' $@

# three DL-downs and two returns, on three writes ahead of F and R
$(MODEL_DIR)/failover_thrice.m: model/failover.m
	@mkdir -p $(MODEL_DIR)
	sed -e 's/^  RB_SLOTS: 2;/  RB_SLOTS: 3;/' -e 's/^  DOWNS: 1;/  DOWNS: 3;/' \
	  -e 's/^  RETURNS: 1;/  RETURNS: 2;/' -e 's/^  PROGRAM: 0;/  PROGRAM: 2;/' $< > $@
	grep -q '^  RB_SLOTS: 3;' $@ && grep -q '^  DOWNS: 3;' $@ && grep -q '^  RETURNS: 2;' $@ \
	  && grep -q '^  PROGRAM: 2;' $@

# Deliberate test fault: the path that dies again always sends its whole
# buffer first. The run passes only if the host's order check fails.
$(MODEL_DIR)/failover_fault.m: $(MODEL_DIR)/failover_thrice.m
	sed -e 's/^\(      last_link_first :=\).*;/\1 false;/' $< > $@
	grep -q '^      last_link_first := false;' $@

model-acknak model-failover: model-%: model/%.m
model-failover_twice model-failover_thrice model-failover_fault: model-%: $(MODEL_DIR)/%.m

model-acknak model-failover model-failover_twice model-failover_thrice:
	@mkdir -p $(MODEL_DIR)
	rumur --deadlock-detection stuck --output $(MODEL_DIR)/$*.c $<
	$(MODEL_CC) -o $(MODEL_DIR)/$* $(MODEL_DIR)/$*.c -lpthread
	timeout $(MODEL_LIMIT) $(MODEL_DIR)/$* > $(MODEL_DIR)/$*.log; \
	  status=$$?; tail -n 6 $(MODEL_DIR)/$*.log; \
	  if [ $$status -eq 124 ]; then echo "$*: no result within $(MODEL_LIMIT) s"; fi; \
	  exit $$status
	grep -q "No error found" $(MODEL_DIR)/$*.log

model-failover_fault:
	rumur --deadlock-detection stuck --output $(MODEL_DIR)/$*.c $<
	$(MODEL_CC) -o $(MODEL_DIR)/$* $(MODEL_DIR)/$*.c -lpthread
	timeout $(MODEL_LIMIT) $(MODEL_DIR)/$* > $(MODEL_DIR)/$*.log; \
	  status=$$?; grep -m1 ' failed$$' $(MODEL_DIR)/$*.log; tail -n 2 $(MODEL_DIR)/$*.log; \
	  if [ $$status -ne 1 ]; then echo "$*: the planted fault was not found"; exit 1; fi
	grep -q 'invariant "a re-sent write lands before any later write" failed' $(MODEL_DIR)/$*.log
