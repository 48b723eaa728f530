# Reference model self test

MODEL_TEST_DIR := build/model/test
MODEL_TEST_BIN := $(MODEL_TEST_DIR)/test_model
MODEL_TEST_SRCS := dv/model/test_model.cpp dv/model/gd_job.cpp dv/model/gd_model.cpp dv/model/gd_cal.cpp dv/model/gd_pwr.cpp dv/model/gd_qwin.cpp

TESTS += test-model
TEST_MODELS += $(MODEL_TEST_BIN)

.PHONY: test-model

$(MODEL_TEST_BIN): $(MODEL_TEST_SRCS) dv/model/gd_model.h dv/alloc/alloc_scenarios.h
	@mkdir -p $(MODEL_TEST_DIR)
	@echo "model: building the self test"
	g++ -O2 -std=c++17 -Wall -Wextra -Idv/model -Idv/alloc -o $@ $(MODEL_TEST_SRCS)

test-model: $(MODEL_TEST_BIN)
	@echo "model: running the self test"
	$(MODEL_TEST_BIN)
