RUMUR   ?= rumur
CC      ?= gcc
CFLAGS  ?= -O2 -mcx16
BUILD   ?= ../../build/model
TIMEOUT ?= 300
# Two threads a run, so that run times hold on a machine that others share
THREADS ?= 2

RUNS := retransmit_preempt retransmit_wait \
        retransmit_acks_preempt_1 retransmit_acks_preempt_2 \
        retransmit_acks_wait_1 retransmit_acks_wait_2 \
        retransmit_wrap_preempt retransmit_wrap_wait \
        retransmit_w1 retransmit_progress \
        retransmit_reorder_preempt retransmit_reorder_wait \
        ctx_pipeline_lines ctx_pipeline_evict ctx_pipeline_one ctx_pipeline_three \
        ctx_pipeline_three_config \
        ctx_pipeline_order read_slots_cumulative read_slots_sack

# MODEL AND CONSTANTS PER RUN
# No rule changes the retransmission mode, so a safety run is split into one
# run per mode that together reach the states of one run of both.
retransmit_preempt_MODEL       := retransmit.m
retransmit_preempt_SET         := NMSG=2 MAXP=4 CAP_DATA=2 CAP_ACK=1 LIVE_CHECK=0 MODES=1 FIRST_MODE=0
retransmit_wait_MODEL          := retransmit.m
retransmit_wait_SET            := NMSG=2 MAXP=4 CAP_DATA=2 CAP_ACK=1 LIVE_CHECK=0 MODES=1 FIRST_MODE=1
# The ACK runs are also split by the length of the first message.
ACKS_SET                       := NMSG=2 MAXP=4 CAP_DATA=1 CAP_ACK=2 LIVE_CHECK=0 MODES=1
retransmit_acks_preempt_1_MODEL := retransmit.m
retransmit_acks_preempt_1_SET   := $(ACKS_SET) FIRST_MODE=0 FIRST_LEN=1
retransmit_acks_preempt_2_MODEL := retransmit.m
retransmit_acks_preempt_2_SET   := $(ACKS_SET) FIRST_MODE=0 FIRST_LEN=2
retransmit_acks_wait_1_MODEL    := retransmit.m
retransmit_acks_wait_1_SET      := $(ACKS_SET) FIRST_MODE=1 FIRST_LEN=1
retransmit_acks_wait_2_MODEL    := retransmit.m
retransmit_acks_wait_2_SET      := $(ACKS_SET) FIRST_MODE=1 FIRST_LEN=2
# The wrap runs leave out the tail-loss probe, which resends only a PSN in
# the window, as every retransmission does, and took them past the limit.
WRAP_SET                       := NMSG=4 MAXP=8 CAP_DATA=2 CAP_ACK=1 BAD_WRITES=0 FIXED=1 LATE_COVER=1 LIVE_CHECK=0 MODES=1 PROBE=0
retransmit_wrap_preempt_MODEL  := retransmit.m
retransmit_wrap_preempt_SET    := $(WRAP_SET) FIRST_MODE=0
retransmit_wrap_wait_MODEL     := retransmit.m
retransmit_wrap_wait_SET       := $(WRAP_SET) FIRST_MODE=1
# A reordering allowance of 2 leaves the SACK rule unused in a window of 2,
# so the probe's mark at una is reached.
retransmit_reorder_preempt_MODEL := retransmit.m
retransmit_reorder_preempt_SET   := NMSG=2 MAXP=4 CAP_DATA=2 CAP_ACK=1 LIVE_CHECK=0 MODES=1 FIRST_MODE=0 REORDER=2
retransmit_reorder_wait_MODEL    := retransmit.m
retransmit_reorder_wait_SET      := NMSG=2 MAXP=4 CAP_DATA=2 CAP_ACK=1 LIVE_CHECK=0 MODES=1 FIRST_MODE=1 REORDER=2
retransmit_w1_MODEL            := retransmit.m
retransmit_w1_SET              := W=1 DATA_LIFE=7 NMSG=2 MAXP=4 CAP_DATA=2 CAP_ACK=1
retransmit_progress_MODEL      := retransmit.m
retransmit_progress_SET        := NMSG=2 MAXP=4 CAP_DATA=1 CAP_ACK=1 PROGRESS_RUN=1
# READs at both ends with one responder slot each. Freeing a slot only when
# the cumulative PSN passes its response deadlocks (see doc/models.rst), and
# freeing it when the response is selectively acknowledged does not.
read_slots_cumulative_MODEL    := read_slots.m
read_slots_cumulative_SET      := SLOTS=1 READS=2 FREE_AT_SACK=0
read_slots_sack_MODEL          := read_slots.m
read_slots_sack_SET            := SLOTS=1 READS=2 FREE_AT_SACK=1
# Client 0 locks as the builder does, in any order with one lock unanswered.
# The three-record runs of two clients check safety and deadlock only,
# because their liveness check does not finish inside the limit, and they
# are split into one without the configuration pipeline and one with it
# where client 0 holds one lock.
ctx_pipeline_lines_MODEL       := ctx_pipeline.m
ctx_pipeline_lines_SET         := KEYS=2
ctx_pipeline_evict_MODEL       := ctx_pipeline.m
ctx_pipeline_evict_SET         := KEYS=2 LINES=1 MAX_LOCKS=1
ctx_pipeline_one_MODEL         := ctx_pipeline.m
ctx_pipeline_one_SET           := CLIENTS=1 MAX_LOCKS=3
ctx_pipeline_three_MODEL       := ctx_pipeline.m
ctx_pipeline_three_SET         := LIVE_CHECK=0 CONFIG=0
ctx_pipeline_three_config_MODEL := ctx_pipeline.m
ctx_pipeline_three_config_SET   := LIVE_CHECK=0 MAX_LOCKS=1
ctx_pipeline_order_MODEL       := ctx_pipeline.m
ctx_pipeline_order_SET         := KEYS=2 DEPTH=2 MAX_LOCKS=1 LIVE_CHECK=0

.PHONY: all $(RUNS)

all:
	@mkdir -p $(BUILD); \
	status=0; \
	for run in $(RUNS); do \
	  $(MAKE) --no-print-directory $$run || status=1; \
	done; \
	exit $$status

# A constant is set by rewriting its declaration line, so the name must match
# one "  NAME: value;" line of the model.
$(RUNS):
	@mkdir -p $(BUILD)
	@sed -e '' $(foreach kv,$($@_SET),-e 's/^  $(firstword $(subst =, ,$(kv))): [0-9]*;/  $(firstword $(subst =, ,$(kv))): $(lastword $(subst =, ,$(kv)));/') \
	  $($@_MODEL) > $(BUILD)/$@.m
	@for kv in $($@_SET); do \
	  grep -q "^  $${kv%%=*}: $${kv#*=};" $(BUILD)/$@.m || { echo "FAIL $@ (no constant $${kv%%=*})"; exit 1; }; \
	done
	@$(RUMUR) --threads $(THREADS) --deadlock-detection stuck $(BUILD)/$@.m --output $(BUILD)/$@.c
	@$(CC) $(CFLAGS) -o $(BUILD)/$@ $(BUILD)/$@.c -lpthread
	@start=$$(date +%s); \
	if timeout $(TIMEOUT) stdbuf -oL $(BUILD)/$@ > $(BUILD)/$@.log 2>&1 && \
	   grep -q 'No error found' $(BUILD)/$@.log; then \
	  echo "PASS $@ ($$(grep -o '[0-9]* states, [0-9]* rules fired' $(BUILD)/$@.log), $$(( $$(date +%s) - start )) s)"; \
	else \
	  echo "FAIL $@ (log $(BUILD)/$@.log)"; \
	  grep -v 'thread [0-9]*:' $(BUILD)/$@.log | tail -n 25 | sed 's/^/    /'; \
	  exit 1; \
	fi
