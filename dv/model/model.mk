# Chojnice-BPU reference model
MODEL_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
MODEL_INC := $(MODEL_DIR)
MODEL_SRCS := $(addprefix $(MODEL_DIR)/,chj_model.cpp chj_pred_pipe.cpp chj_tables.cpp \
  chj_ftq.cpp chj_train.cpp chj_smt_arb.cpp chj_iso_ctrl.cpp chj_apb_regs.cpp \
  chj_tage.cpp chj_history.cpp chj_ras.cpp chj_repair_check.cpp \
  chj_dep_pred.cpp chj_pce.cpp chj_corr.cpp)
MODEL_TEST_BIN := $(or $(BUILD),build)/model/test_model
MODEL_PCE_TEST_BIN := $(or $(BUILD),build)/model/test_precompute

$(MODEL_TEST_BIN): $(MODEL_SRCS) $(MODEL_DIR)/test_model.cpp $(wildcard $(MODEL_DIR)/*.h)
	mkdir -p $(dir $@)
	$(CXX) -O2 -std=c++17 -Wall -Wextra -Werror -I$(MODEL_INC) $(MODEL_SRCS) \
	  $(MODEL_DIR)/test_model.cpp -o $@

$(MODEL_PCE_TEST_BIN): $(MODEL_SRCS) $(MODEL_DIR)/test_precompute.cpp $(wildcard $(MODEL_DIR)/*.h)
	mkdir -p $(dir $@)
	$(CXX) -O2 -std=c++17 -Wall -Wextra -Werror -I$(MODEL_INC) $(MODEL_SRCS) \
	  $(MODEL_DIR)/test_precompute.cpp -o $@

# Run the model self-tests
test-model: $(MODEL_TEST_BIN) $(MODEL_PCE_TEST_BIN)
	$(MODEL_TEST_BIN)
	$(MODEL_PCE_TEST_BIN)
