# Credit protocol models

SHELL := /bin/bash
CHECK := ./check.sh
export MODEL_BUILD ?= $(abspath ../build/model)
export MODEL_THREADS ?= 2
export MODEL_LIMIT ?= 600

MSG_ONE := VOQS=1 STATUS_SLOTS=1 CREDIT_SLOTS=2
MSG_PAIR := VOQS=2 COUNT_MOD=8 COUNT_HALF=4 BACKLOG=1 LAG=1 STATUS_SLOTS=1 CREDIT_SLOTS=1 \
	SOURCE_RESETS=1 APB_RESETS=0
MSG_CALM := VOQS=1 STATUS_SLOTS=1 CREDIT_SLOTS=2 SOURCE_RESETS=0 EGRESS_RESETS=0 APB_RESETS=0
PIPE_ONE := VOQS=1 BACKLOG=3 POOL=3
PIPE_PAIR := VOQS=2 POOL=1

.PHONY: all check counterexamples clean

all: check counterexamples

# The rules and the pipeline as specified must pass
check:
	$(CHECK) msg_one credit_msg.m $(MSG_ONE)
	$(CHECK) msg_pair credit_msg.m $(MSG_PAIR)
	$(CHECK) pipe_one isched_pipe.m $(PIPE_ONE)
	$(CHECK) pipe_pair isched_pipe.m $(PIPE_PAIR)

# Each rule change and each bypass must be needed, so each variant must fail
counterexamples:
	$(CHECK) cx_no_session credit_msg.m expect=fail $(MSG_ONE) SOURCE_CHECKS_SESSION=0
	$(CHECK) cx_apb_clears_session credit_msg.m expect=fail $(MSG_ONE) APB_KEEPS_SESSION=0
	$(CHECK) cx_echo_per_source credit_msg.m expect=fail $(MSG_PAIR) ECHO_PER_FLOW=0
	$(CHECK) cx_behind_adoption credit_msg.m expect=fail $(MSG_ONE) NO_BEHIND_ADOPTION=0
	$(CHECK) cx_no_forfeit credit_msg.m expect=fail $(MSG_CALM) FORFEIT=0
	$(CHECK) cx_forfeit_no_repeat credit_msg.m expect=fail $(MSG_CALM) FORFEIT_REPEATS=0
	$(CHECK) cx_probe_no_handover credit_msg.m expect=fail $(MSG_CALM) PROBE_HANDOVER=0
	$(CHECK) cx_whole_credit_charge credit_msg.m expect=fail $(MSG_CALM) SHAPER_CHARGE=0
	$(CHECK) cx_no_pick_bypass_write isched_pipe.m expect=fail $(PIPE_ONE) PICK_BYPASS_WRITE=0
	$(CHECK) cx_no_pick_bypass_written isched_pipe.m expect=fail $(PIPE_ONE) PICK_BYPASS_WRITTEN=0
	$(CHECK) cx_no_credit_bypass_write isched_pipe.m expect=fail $(PIPE_ONE) CREDIT_BYPASS_WRITE=0
	$(CHECK) cx_no_credit_bypass_written isched_pipe.m expect=fail $(PIPE_ONE) CREDIT_BYPASS_WRITTEN=0
	$(CHECK) cx_lock_in_write isched_pipe.m expect=fail $(PIPE_PAIR) LOCK_IN_COMPUTE=0

clean:
	rm -rf $(MODEL_BUILD)
