# Murphi models of the subscription protocol and the state pipeline, and of
# the HSR/PRP duplicate discard and its table pipeline

MODEL_DIR := dv/murphi
MODEL_BUILD := build/murphi
MODEL_HSR_BUILD := build/murphi_hsr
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

define model_hsr
	@$(MODEL_RUN) $(MODEL_DIR)/dmp_hsr_protocol.m $(MODEL_HSR_BUILD) dmp_hsr_protocol pass
	@$(MODEL_RUN) $(MODEL_DIR)/dmp_hsr_pipeline.m $(MODEL_HSR_BUILD) dmp_hsr_pipeline pass
	@$(MODEL_RUN) $(MODEL_DIR)/dmp_hsr_pipeline.m $(MODEL_HSR_BUILD) dmp_hsr_pipeline_store_forward \
	  pass CUT_THROUGH false
endef

define model_hsr_variants
	@$(VARIANT_RUN) $(MODEL_DIR)/dmp_hsr_protocol.m $(MODEL_HSR_BUILD) hsr_protocol_take_back_off \
	  "first copy not forwarded" TAKE_BACK false
	@$(VARIANT_RUN) $(MODEL_DIR)/dmp_hsr_protocol.m $(MODEL_HSR_BUILD) hsr_protocol_free_if_inserted \
	  "own frame forwarded" FREE_IF_INSERTED true
	@$(VARIANT_RUN) $(MODEL_DIR)/dmp_hsr_protocol.m $(MODEL_HSR_BUILD) hsr_protocol_delivered_ignored \
	  "frame delivered twice" DELIVERED_CHECKED false
	@$(VARIANT_RUN) $(MODEL_DIR)/dmp_hsr_protocol.m $(MODEL_HSR_BUILD) hsr_protocol_late_head_acts \
	  "first copy not forwarded" LATE_HEAD_IDLE false
	@$(VARIANT_RUN) $(MODEL_DIR)/dmp_hsr_protocol.m $(MODEL_HSR_BUILD) hsr_protocol_end_miss_unexpected \
	  "end token misses the entry of its head token" END_INSERTS_AGAIN false
	@$(VARIANT_RUN) $(MODEL_DIR)/dmp_hsr_pipeline.m $(MODEL_HSR_BUILD) hsr_pipeline_forwarding_off \
	  "decision stage uses a bucket read older than a write" FORWARDING false
	@$(VARIANT_RUN) $(MODEL_DIR)/dmp_hsr_pipeline.m $(MODEL_HSR_BUILD) hsr_pipeline_take_back_off \
	  "first copy not forwarded" TAKE_BACK false
	@$(VARIANT_RUN) $(MODEL_DIR)/dmp_hsr_pipeline.m $(MODEL_HSR_BUILD) hsr_pipeline_free_by_way \
	  "frame forwarded twice in one direction" FREE_BY_WAY true
	@$(VARIANT_RUN) $(MODEL_DIR)/dmp_hsr_pipeline.m $(MODEL_HSR_BUILD) hsr_pipeline_delivered_ignored \
	  "frame delivered twice" DELIVERED_CHECKED false
	@$(VARIANT_RUN) $(MODEL_DIR)/dmp_hsr_pipeline.m $(MODEL_HSR_BUILD) hsr_pipeline_late_head_acts \
	  "first copy not forwarded" LATE_HEAD_IDLE false
endef

.PHONY: model model-protocol model-pipeline model-variants model-hsr

# Run one model at a time, each on two threads
model:
	$(model_protocol)
	$(model_pipeline)
	$(model_variants)
	$(model_hsr)
	$(model_hsr_variants)
	@echo "model: all runs passed"

model-protocol:
	$(model_protocol)

model-pipeline:
	$(model_pipeline)

model-variants:
	$(model_variants)

model-hsr:
	$(model_hsr)
	$(model_hsr_variants)
