# Equalizer figures measured on the RTL

JEQ_ACC_DIR := $(BUILD)/jeq/accuracy
JEQ_ACC_SIM_DIR := $(BUILD)/jeq/acc_sim
JEQ_ACCURACY_ARGS ?=
JEQ_ACCURACY_LONG_ARGS ?=
JEQ_ACCURACY_LONG_TIMEOUT ?= 3600

.PHONY: jeq-accuracy jeq-accuracy-long

# A few sectors a target at random offsets up to 0.2%, in CI
jeq-accuracy: $(JEQ_RTL_LIST)
	@mkdir -p $(JEQ_ACC_SIM_DIR)
	@echo "make jeq-accuracy: building tb_jeq_acc ($(SIM))"
	@$(call sim_build_$(SIM),tb_jeq_acc,$(JEQ_ACC_SIM_DIR),dv/jeq/acc/tb_jeq_acc.f) \
	  > $(JEQ_ACC_SIM_DIR)/build.log 2>&1 || { tail -n 20 $(JEQ_ACC_SIM_DIR)/build.log; \
	  echo "make jeq-accuracy: FAILED, tb_jeq_acc did not build"; exit 1; }
	@$(PYTHON) dv/jeq/acc/run_jeq_acc.py --out $(JEQ_ACC_DIR) --log $(JEQ_ACC_SIM_DIR)/sim.log \
	  --timeout $(TEST_TIMEOUT) --fail-pattern '$(sim_fail_re_$(SIM))' $(JEQ_ACCURACY_ARGS) -- \
	  $(call sim_run_$(SIM),tb_jeq_acc,$(JEQ_ACC_SIM_DIR),dv/jeq/acc/tb_jeq_acc.f,@PLUSARGS@)

# Full sectors for slips, the acquisition points, the joint gain and the LMS, outside CI
jeq-accuracy-long: $(JEQ_RTL_LIST)
	@$(MAKE) --no-print-directory jeq-accuracy JEQ_ACC_DIR=$(BUILD)/jeq/accuracy-long \
	  JEQ_ACC_SIM_DIR=$(BUILD)/jeq/acc_long_sim TEST_TIMEOUT=$(JEQ_ACCURACY_LONG_TIMEOUT) \
	  JEQ_ACCURACY_ARGS="--name jeq-accuracy-long --profile long $(JEQ_ACCURACY_LONG_ARGS) $(JEQ_ACCURACY_ARGS)"
