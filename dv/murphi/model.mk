# Murphi models of the subscription protocol and the state pipeline

MODEL_DIR := dv/murphi
MODEL_BUILD := build/murphi
MODEL_RUN := bash $(MODEL_DIR)/run_model.sh
VARIANT_RUN := MODEL_THREADS=1 $(MODEL_RUN)

define model_protocol
	@$(MODEL_RUN) $(MODEL_DIR)/dmp_protocol.m $(MODEL_BUILD) dmp_protocol pass
endef

define model_pipeline
	@$(MODEL_RUN) $(MODEL_DIR)/dmp_pipeline.m $(MODEL_BUILD) dmp_pipeline pass
endef

# Each variant breaks one rule and must stop on its first counterexample,
# so it runs on one thread to find the shortest one
define model_variants
	@$(VARIANT_RUN) $(MODEL_DIR)/dmp_pipeline.m $(MODEL_BUILD) forward_s7_s8 \
	  "read of undefined value in word" FORWARD_DEPTH 2
	@$(VARIANT_RUN) $(MODEL_DIR)/dmp_pipeline.m $(MODEL_BUILD) forward_s7 \
	  "S6 uses a state read older than a write" FORWARD_DEPTH 1
	@$(VARIANT_RUN) $(MODEL_DIR)/dmp_pipeline.m $(MODEL_BUILD) cancel_two \
	  "sweeper decides on a deadline read older than a write" CANCEL_DEPTH 2
	@$(VARIANT_RUN) $(MODEL_DIR)/dmp_pipeline.m $(MODEL_BUILD) cancel_one \
	  "sweeper decides on a deadline read older than a write" CANCEL_DEPTH 1
	@$(VARIANT_RUN) $(MODEL_DIR)/dmp_pipeline.m $(MODEL_BUILD) sweep_forward_s8 \
	  "S6 uses an alarm flag built on a bad deadline read" SWEEP_FORWARD_DEPTH 1
	@$(VARIANT_RUN) $(MODEL_DIR)/dmp_pipeline.m $(MODEL_BUILD) sweep_forward_none \
	  "S6 uses an alarm flag built on a bad deadline read" SWEEP_FORWARD_DEPTH 0
	@$(VARIANT_RUN) $(MODEL_DIR)/dmp_pipeline.m $(MODEL_BUILD) sweep_alarm_unseen \
	  "alarm flag differs from the reference" SWEEP_ALARM_SEEN false
	@$(VARIANT_RUN) $(MODEL_DIR)/dmp_pipeline.m $(MODEL_BUILD) early_cancel_unseen \
	  "alarm flag differs from the reference" EARLY_CANCEL_SEEN false
	@$(VARIANT_RUN) $(MODEL_DIR)/dmp_pipeline.m $(MODEL_BUILD) flag_unmasked \
	  "alarm flag differs from the reference" FLAG_MASKED false
	@$(VARIANT_RUN) $(MODEL_DIR)/dmp_protocol.m $(MODEL_BUILD) late_margin_zero \
	  "ALARM before the deadline" LATE_MARGIN 0
	@$(VARIANT_RUN) $(MODEL_DIR)/dmp_protocol.m $(MODEL_BUILD) slow_channel \
	  "INITIAL reloaded an older frame" MAX_AGE 3
	@$(VARIANT_RUN) $(MODEL_DIR)/dmp_protocol.m $(MODEL_BUILD) same_by_equality \
	  "frame matches no row of the class table" SAME_IS_EQUAL true
endef

.PHONY: model model-protocol model-pipeline model-variants

# Run one model at a time, each on two threads
model:
	$(model_protocol)
	$(model_pipeline)
	$(model_variants)
	@echo "model: all runs passed"

model-protocol:
	$(model_protocol)

model-pipeline:
	$(model_pipeline)

model-variants:
	$(model_variants)
