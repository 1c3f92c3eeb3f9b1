MODEL_DIR := dv/model
MODEL_OBJ := obj/model
MODEL_CXX ?= g++
MODEL_CXXFLAGS ?= -O2 -std=c++17 -Wall -Wextra
MODEL_SRC := $(MODEL_DIR)/iny_ref_model.cpp \
             $(MODEL_DIR)/iny_line_model.cpp \
             $(MODEL_DIR)/iny_scoreboard.cpp \
             $(MODEL_DIR)/iny_scoreboard_link.cpp \
             $(MODEL_DIR)/iny_scoreboard_timeout.cpp \
             $(MODEL_DIR)/iny_log_model.cpp \
             $(MODEL_DIR)/iny_snoop_bound.cpp \
             $(MODEL_DIR)/iny_timeout_bound.cpp
MODEL_HDR := $(wildcard $(MODEL_DIR)/*.h)

.PHONY: model-selftest

model-selftest: $(MODEL_OBJ)/iny_model_selftest
	$(MODEL_OBJ)/iny_model_selftest

$(MODEL_OBJ)/iny_model_selftest: $(MODEL_SRC) $(MODEL_DIR)/iny_model_selftest.cpp $(MODEL_HDR)
	@mkdir -p $(MODEL_OBJ)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -I$(MODEL_DIR) -o $@ $(MODEL_SRC) $(MODEL_DIR)/iny_model_selftest.cpp
