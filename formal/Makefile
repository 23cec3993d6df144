# Formal proofs of the frame and the simulation runs of the same properties

ROOT := $(abspath ..)
BUILD ?= $(ROOT)/build/formal
SBY ?= sby
SIM ?= $(ROOT)/tools/sim.sh
SEEDS ?= 1 2 3

PROOFS := detect triple vote port lock
SIM_RUNS := $(addprefix sim-,$(PROOFS))

# Tasks of each proof, as named in its .sby file
detect_TASKS := detect.prove detect.cover detect.idle detect.code
triple_TASKS := triple.prove triple.cover triple.flushed
vote_TASKS := vote.prove vote.cover
port_TASKS := port.prove port.cover
lock_TASKS := lock.copies lock.join lock.exit lock.cover
TASKS := $(foreach proof,$(PROOFS),$($(proof)_TASKS))

# Tasks that fit the CI budget
CI_TASKS := detect.prove detect.cover detect.idle detect.code triple.prove triple.cover \
  vote.prove vote.cover port.prove port.cover lock.copies lock.join lock.exit lock.cover

# Wall-clock limit of one task in seconds. A task that reaches it is stopped and fails.
TASK_LIMIT ?= 1800

.PHONY: all ci $(PROOFS) $(TASKS) sim $(SIM_RUNS) sim-lock-safe summary clean

all: $(PROOFS) sim

# A task records its status and never stops the others; its proof target judges it.
# The work directory goes first, or a stale status of an earlier run would stand.
$(TASKS):
	@mkdir -p $(BUILD)
	@proof=$(basename $@); task=$(subst .,,$(suffix $@)); dir=$(BUILD)/$${proof}_$${task}; \
	rm -rf $$dir $$dir.time; \
	start=$$(date +%s); \
	timeout -k 30 $(TASK_LIMIT) $(SBY) -f pdl_$$proof.sby $$task -d $$dir > $$dir.log 2>&1; \
	case $$? in 124|137) mkdir -p $$dir; echo "TIMEOUT after $(TASK_LIMIT) s" > $$dir/status ;; esac; \
	echo "$$(( $$(date +%s) - start )) s" > $$dir.time; \
	echo "$$proof $$task: $$(cat $$dir/status 2>/dev/null || echo 'no status'), $$(cat $$dir.time)"

# A proof passes only when every one of its tasks passed
define check_tasks
	@status=0; \
	for name in $(1); do \
	  dir=$(BUILD)/$$(echo $$name | tr . _); \
	  case "$$(cat $$dir/status 2>/dev/null)" in PASS*) ;; *) status=1; echo "$$name failed" ;; esac; \
	done; \
	exit $$status
endef

ci: $(CI_TASKS)
	$(call check_tasks,$^)

detect: $(detect_TASKS)
	$(call check_tasks,$^)

triple: $(triple_TASKS)
	$(call check_tasks,$^)

vote: $(vote_TASKS)
	$(call check_tasks,$^)

port: $(port_TASKS)
	$(call check_tasks,$^)

lock: $(lock_TASKS)
	$(call check_tasks,$^)

sim: $(SIM_RUNS) sim-lock-safe

# Each run passes only with its summary line and no failure, on every seed
$(SIM_RUNS): sim-%:
	@mkdir -p $(BUILD)/sim
	@status=0; \
	for seed in $(SEEDS); do \
	  log=$(BUILD)/sim/$*_$$seed.log; \
	  (cd $(ROOT) && $(SIM) -f formal/sim/$*.f --top tb --seed $$seed) > $$log 2>&1 || status=1; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log | tail -n 1); \
	  echo "$* seed $$seed: $${line:-no summary line}"; \
	  case "$$line" in *" passed, 0 failed") ;; *) status=1 ;; esac; \
	done; \
	exit $$status

# Directed replay of a sequencer case that failed on an earlier version
sim-lock-safe:
	@mkdir -p $(BUILD)/sim
	@log=$(BUILD)/sim/$@.log; \
	(cd $(ROOT) && $(SIM) -f formal/sim/lock.f --top tb --seed 1 +safe_at_last_release) > $$log 2>&1; \
	status=$$?; \
	line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log | tail -n 1); \
	echo "$@: $${line:-no summary line}"; \
	case "$$line" in *" passed, 0 failed") exit $$status ;; *) exit 1 ;; esac

summary:
	@for name in $(TASKS); do \
	  dir=$(BUILD)/$$(echo $$name | tr . _); \
	  if [ -f $$dir/status ]; then echo "$$name: $$(cat $$dir/status), $$(cat $$dir.time)"; \
	  elif [ -e $$dir ]; then echo "$$name: no status"; \
	  else echo "$$name: not run"; fi; \
	done

clean:
	rm -rf $(BUILD)
