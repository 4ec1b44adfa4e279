# Protocol models

MODEL_DIR := dv/model
MODEL_BUILD := build/model
MODEL_TIMEOUT ?= 300
MODEL_THREADS ?= 2
MODEL_CFLAGS := -O2 -mcx16 -pthread
MODEL_RUMUR := rumur --threads $(MODEL_THREADS) --set-capacity 2000000000 --pack-state off

# $(1) name, $(2) source, $(3) sed edits, $(4) deadlock mode, $(5) more
# verifier options, $(6) time limit in seconds
define model_run
	@mkdir -p $(MODEL_BUILD)
	sed -e '' $(3) $(2) > $(MODEL_BUILD)/$(1).m
	@changed=$$(diff $(2) $(MODEL_BUILD)/$(1).m | grep -c '^>'); \
	if [ $$changed -ne $(words $(filter -e,$(3))) ]; then \
	  echo "$(1): $$changed of $(words $(filter -e,$(3))) configuration edits applied"; exit 1; fi
	$(MODEL_RUMUR) --deadlock-detection $(4) $(5) --output $(MODEL_BUILD)/$(1).c $(MODEL_BUILD)/$(1).m
	cc $(MODEL_CFLAGS) -o $(MODEL_BUILD)/$(1) $(MODEL_BUILD)/$(1).c
	@status=0; timeout $(or $(6),$(MODEL_TIMEOUT)) $(MODEL_BUILD)/$(1) > $(MODEL_BUILD)/$(1).log 2>&1 || status=$$?; \
	grep -E "states, .* rules fired" $(MODEL_BUILD)/$(1).log || true; \
	if [ $$status -eq 124 ]; then echo "$(1): FAIL, out of time after $(or $(6),$(MODEL_TIMEOUT)) s"; exit 1; fi; \
	if [ $$status -ne 0 ] || ! grep -q "No error found" $(MODEL_BUILD)/$(1).log; then \
	  message=$$(grep -A2 "error trace for the error" $(MODEL_BUILD)/$(1).log | sed -n 3p); \
	  if [ -n "$$message" ]; then echo "$$message"; \
	  else grep -E "failed|Assertion|deadlock" $(MODEL_BUILD)/$(1).log | head -3; fi; \
	  echo "$(1): FAIL, see $(MODEL_BUILD)/$(1).log"; exit 1; fi; \
	echo "$(1): pass"
endef

# Every message run covers its whole state space. One line does not fit
# the time limit in one run on a loaded machine, so it is split by what each
# run leaves out: the first has the requesters read only, the second has no
# consults, the third no pushes and the fourth only one requester. The
# two-line run adds a second line of the same home that shares the tracker's
# entries and Retry path, and leaves out the pushes, back-invalidations and
# consults of the first line.
MODEL_MSG_EDIT := -e 's/^  RemoteWriteOn: true;/  RemoteWriteOn: false;/'
MODEL_REMOTE_WRITERS_EDIT := -e 's/^  LocalOn: true;/  LocalOn: false;/'
MODEL_CONSULTS_EDIT := -e 's/^  PushOn: true;/  PushOn: false;/'
MODEL_ONE_REQUESTER_EDIT := -e 's/^  NumSockets: 3;/  NumSockets: 2;/'
MODEL_TWO_LINES_EDIT := -e 's/^  OtherLine: false;/  OtherLine: true;/' \
  -e 's/^  PushOn: true;/  PushOn: false;/' -e 's/^  VictimOn: true;/  VictimOn: false;/' \
  -e 's/^  LocalOn: true;/  LocalOn: false;/'

# The pipeline model with four requests over two sets does not fit the time
# limit either. Two runs keep both sets with three requests, with two banks
# and with one, and the third keeps four requests on the two lines of one set.
MODEL_PIPE_EDIT := -e 's/^  Requests: 4;/  Requests: 3;/'
MODEL_PIPE_ONE_BANK_EDIT := $(MODEL_PIPE_EDIT) -e 's/^  NumBanks: 2;/  NumBanks: 1;/'
MODEL_PIPE_ONE_SET_EDIT := -e 's/^  NumSets: 2;/  NumSets: 1;/' \
  -e 's/^  NumBanks: 2;/  NumBanks: 1;/'

.PHONY: model model-msg model-msg-remote-writers model-msg-consults model-msg-one-requester
.PHONY: model-msg-two-lines
.PHONY: model-pipe model-pipe-one-bank model-pipe-one-set model-extra $(MODEL_EXTRA)

model: model-msg model-msg-remote-writers model-msg-consults model-msg-one-requester \
  model-msg-two-lines model-pipe model-pipe-one-bank model-pipe-one-set

model-msg:
	$(call model_run,glc_msg,$(MODEL_DIR)/glc_msg.m,$(MODEL_MSG_EDIT),stuck)

model-msg-remote-writers:
	$(call model_run,glc_msg_remote_writers,$(MODEL_DIR)/glc_msg.m,$(MODEL_REMOTE_WRITERS_EDIT),stuck)

model-msg-consults:
	$(call model_run,glc_msg_consults,$(MODEL_DIR)/glc_msg.m,$(MODEL_CONSULTS_EDIT),stuck)

model-msg-one-requester:
	$(call model_run,glc_msg_one_requester,$(MODEL_DIR)/glc_msg.m,$(MODEL_ONE_REQUESTER_EDIT),stuck)

model-msg-two-lines:
	$(call model_run,glc_msg_two_lines,$(MODEL_DIR)/glc_msg.m,$(MODEL_TWO_LINES_EDIT),stuck)

model-pipe:
	$(call model_run,glc_pipe,$(MODEL_DIR)/glc_pipe.m,$(MODEL_PIPE_EDIT),off)

model-pipe-one-bank:
	$(call model_run,glc_pipe_one_bank,$(MODEL_DIR)/glc_pipe.m,$(MODEL_PIPE_ONE_BANK_EDIT),off)

model-pipe-one-set:
	$(call model_run,glc_pipe_one_set,$(MODEL_DIR)/glc_pipe.m,$(MODEL_PIPE_ONE_SET_EDIT),off)

# Each settled fix switched off in turn, in the message run that holds its
# case, and the tracker's two victim rules switched off in the two-bank
# pipeline run. Fix b is also run with its check part alone, in the
# one-requester run without back-invalidations, so that only a consult can
# send the SnpInv. All are expected to fail, and none is part of the model
# target.
MODEL_EXTRA := model-no-fix-a model-no-fix-b model-fix-b-check-only model-no-fix-c \
  model-pipe-no-issue-hold model-pipe-no-drop

model-extra:
	-@$(MAKE) --no-print-directory model-no-fix-a
	-@$(MAKE) --no-print-directory model-no-fix-b
	-@$(MAKE) --no-print-directory model-fix-b-check-only
	-@$(MAKE) --no-print-directory model-no-fix-c
	-@$(MAKE) --no-print-directory model-pipe-no-issue-hold
	-@$(MAKE) --no-print-directory model-pipe-no-drop

model-no-fix-a:
	$(call model_run,glc_msg_no_fix_a,$(MODEL_DIR)/glc_msg.m,$(MODEL_CONSULTS_EDIT) -e 's/^  FixSnoopFromWriteBack: true;/  FixSnoopFromWriteBack: false;/',stuck)

model-no-fix-b:
	$(call model_run,glc_msg_no_fix_b,$(MODEL_DIR)/glc_msg.m,$(MODEL_REMOTE_WRITERS_EDIT) -e 's/^  FixUpgradeToRdOwn: true;/  FixUpgradeToRdOwn: false;/',stuck)

model-fix-b-check-only:
	$(call model_run,glc_msg_fix_b_check_only,$(MODEL_DIR)/glc_msg.m,$(MODEL_ONE_REQUESTER_EDIT) -e 's/^  VictimOn: true;/  VictimOn: false;/' -e 's/^  FixUpgradeWhileSnpInvOpen: true;/  FixUpgradeWhileSnpInvOpen: false;/',stuck)

model-no-fix-c:
	$(call model_run,glc_msg_no_fix_c,$(MODEL_DIR)/glc_msg.m,$(MODEL_REMOTE_WRITERS_EDIT) -e 's/^  FixPushDropOnOwnRequest: true;/  FixPushDropOnOwnRequest: false;/',stuck)

model-pipe-no-issue-hold:
	$(call model_run,glc_pipe_no_issue_hold,$(MODEL_DIR)/glc_pipe.m,$(MODEL_PIPE_EDIT) -e 's/^  HoldLookupIssue: true;/  HoldLookupIssue: false;/',off)

model-pipe-no-drop:
	$(call model_run,glc_pipe_no_drop,$(MODEL_DIR)/glc_pipe.m,$(MODEL_PIPE_EDIT) -e 's/^  DropDemotedIssue: true;/  DropDemotedIssue: false;/',off)

# The poison model with one failed link. Socket poison, the failure and the
# requesters' writes meet in the first run, pushes meet socket poison in the
# second, and pushes meet a viral home in the third, whose producer is the
# home's own core. None of them is part of the model target yet.
MODEL_POISON_EDIT := -e 's/^  LocalOn: true;/  LocalOn: false;/' \
  -e 's/^  PushOn: true;/  PushOn: false;/' -e 's/^  VictimOn: true;/  VictimOn: false;/'
MODEL_POISON_PUSH_EDIT := -e 's/^  FailOn: true;/  FailOn: false;/' \
  -e 's/^  LocalOn: true;/  LocalOn: false;/'
MODEL_POISON_VIRAL_PUSH_EDIT := -e 's/^  RemoteWriteOn: true;/  RemoteWriteOn: false;/' \
  -e 's/^  VictimOn: true;/  VictimOn: false;/' -e 's/^  PoisonOn: true;/  PoisonOn: false;/' \
  -e 's/^  AfterFailure: 1;/  AfterFailure: 0;/'

MODEL_POISON_EXTRA := model-poison-no-downgrade model-poison-no-push-drop \
  model-poison-no-quiet-grant model-poison-no-timeout-poison model-poison-no-viral-answer \
  model-poison-no-owner-request model-poison-no-viral-upgrade

.PHONY: model-poison model-poison-push model-poison-viral-push model-poison-extra \
  $(MODEL_POISON_EXTRA)

model-poison:
	$(call model_run,glc_poison,$(MODEL_DIR)/glc_poison.m,$(MODEL_POISON_EDIT),stuck)

model-poison-push:
	$(call model_run,glc_poison_push,$(MODEL_DIR)/glc_poison.m,$(MODEL_POISON_PUSH_EDIT),stuck)

model-poison-viral-push:
	$(call model_run,glc_poison_viral_push,$(MODEL_DIR)/glc_poison.m,$(MODEL_POISON_VIRAL_PUSH_EDIT),stuck)

# Each containment fix switched off in the run that holds its case. All are
# expected to fail.
model-poison-extra:
	-@for target in $(MODEL_POISON_EXTRA); do $(MAKE) --no-print-directory $$target; done

model-poison-no-downgrade:
	$(call model_run,glc_poison_no_downgrade,$(MODEL_DIR)/glc_poison.m,$(MODEL_POISON_PUSH_EDIT) -e 's/^  FixPoisonedDowngrade: true;/  FixPoisonedDowngrade: false;/',stuck)

model-poison-no-push-drop:
	$(call model_run,glc_poison_no_push_drop,$(MODEL_DIR)/glc_poison.m,$(MODEL_POISON_VIRAL_PUSH_EDIT) -e 's/^  FixDropPoisonedPush: true;/  FixDropPoisonedPush: false;/',stuck)

model-poison-no-quiet-grant:
	$(call model_run,glc_poison_no_quiet_grant,$(MODEL_DIR)/glc_poison.m,$(MODEL_POISON_EDIT) -e 's/^  FixQuietAfterGrant: true;/  FixQuietAfterGrant: false;/',stuck)

model-poison-no-timeout-poison:
	$(call model_run,glc_poison_no_timeout_poison,$(MODEL_DIR)/glc_poison.m,$(MODEL_POISON_EDIT) -e 's/^  FixTimeoutPoisonsOwner: true;/  FixTimeoutPoisonsOwner: false;/',stuck)

model-poison-no-viral-answer:
	$(call model_run,glc_poison_no_viral_answer,$(MODEL_DIR)/glc_poison.m,$(MODEL_POISON_EDIT) -e 's/^  FixViralAnswerPoisons: true;/  FixViralAnswerPoisons: false;/',stuck)

model-poison-no-owner-request:
	$(call model_run,glc_poison_no_owner_request,$(MODEL_DIR)/glc_poison.m,$(MODEL_POISON_EDIT) -e 's/^  FixOwnerRequestPoisons: true;/  FixOwnerRequestPoisons: false;/',stuck)

model-poison-no-viral-upgrade:
	$(call model_run,glc_poison_no_viral_upgrade,$(MODEL_DIR)/glc_poison.m,$(MODEL_POISON_EDIT) -e 's/^  FixViralUpgradeData: true;/  FixViralUpgradeData: false;/',stuck)
