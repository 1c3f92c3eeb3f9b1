# TOP-LEVEL SIMULATION HARNESS

DV_RTL_F     ?= rtl/iny_dcoh.f
DV_CHK_F     ?= rtl/iny_chk.f
DV_MODEL_DIR ?= dv/model
DV_OBJ_DIR   ?= obj/vsim
DV_SIM_BIN   ?= obj/iny_sim
DV_JOBS      ?= $(shell scripts/jobs.sh 600)

DV_SIM_SRC   := $(wildcard dv/sim/*.cpp)
DV_SIM_HDR   := $(wildcard dv/sim/*.h)
DV_MODEL_SRC  = $(filter-out %selftest.cpp,$(wildcard $(DV_MODEL_DIR)/*.cpp))
DV_MODEL_HDR  = $(wildcard $(DV_MODEL_DIR)/*.h)
DV_FILE_LISTS = $(DV_RTL_F) $(wildcard $(DV_CHK_F))
DV_RTL_SRC    = $(shell sed -e 's/\#.*//' -e 's://.*::' $(DV_FILE_LISTS) 2>/dev/null | grep -v '^[[:space:]]*[-+]' | grep -v '^[[:space:]]*$$')

DV_VERILATOR_FLAGS := --cc --exe --build -j $(DV_JOBS) --top-module iny_dcoh \
	--x-initial unique --x-assign unique --assert -O2 -Wno-fatal
DV_COV_FLAGS       := --coverage-line --coverage-user

# With TEST_COVERAGE=1 the test harness carries the coverage counters and make test keeps every run's counts,
# so that make coverage reports on those runs instead of building and running a second harness (CI does this).
TEST_COVERAGE ?= 0
DV_SIM_FLAGS  := $(DV_VERILATOR_FLAGS) $(if $(filter 1,$(TEST_COVERAGE)),$(DV_COV_FLAGS))

DV_SIM_CMD = verilator $(DV_SIM_FLAGS) $(addprefix -f ,$(DV_FILE_LISTS)) --Mdir $(DV_OBJ_DIR) \
	-CFLAGS "-std=c++17 -I$(abspath dv/sim) -I$(abspath $(DV_MODEL_DIR)) -I$(abspath sw)" \
	-o $(abspath $(DV_SIM_BIN)) \
	$(abspath $(DV_SIM_SRC)) $(abspath $(DV_MODEL_SRC))

# user plus system seconds of the children, from the second line of the shell's times
DV_CPU_OF = awk 'END { split($$1, user, "m"); split($$2, sys, "m"); printf "%d", user[1] * 60 + user[2] + sys[1] * 60 + sys[2] }'

.PHONY: sim sim-test dv-flags-force

sim: $(DV_SIM_BIN)

# The stamp is rewritten only when the options change, so switching TEST_COVERAGE rebuilds the harness.
$(DV_OBJ_DIR)/options.txt: dv-flags-force
	@mkdir -p $(@D)
	@echo '$(subst -j $(DV_JOBS),,$(DV_SIM_FLAGS))' | cmp -s - $@ || echo '$(subst -j $(DV_JOBS),,$(DV_SIM_FLAGS))' > $@

$(DV_SIM_BIN): $(DV_FILE_LISTS) $(DV_RTL_SRC) $(DV_SIM_SRC) $(DV_SIM_HDR) $(DV_MODEL_SRC) $(DV_MODEL_HDR) dv/dv.mk \
		$(DV_OBJ_DIR)/options.txt
	@test -f $(DV_RTL_F) || { echo "dv.mk: missing $(DV_RTL_F)"; exit 1; }
	@mkdir -p $(DV_OBJ_DIR) $(dir $(DV_SIM_BIN))
	@echo '$(DV_SIM_CMD)'
	@start=$$SECONDS; $(DV_SIM_CMD); rc=$$?; times > $(DV_OBJ_DIR)/build.times; \
		echo "dv.mk: $(DV_SIM_BIN) built in $$((SECONDS - start))s and $$($(DV_CPU_OF) $(DV_OBJ_DIR)/build.times)" \
			"CPU-seconds"; \
		exit $$rc

sim-test: $(DV_SIM_BIN)
	DV_SIM_BIN=$(DV_SIM_BIN) bash dv/run_tests.sh

# COVERAGE-INSTRUMENTED HARNESS
# Same sources and checks as the test build, in its own object folder, with line, branch and cover-property
# counters. Each run writes its counts to INY_COV_DIR.

DV_COV_OBJ_DIR ?= obj/vcov
DV_COV_SIM_BIN ?= obj/iny_sim_cov
DV_COV_JOBS    ?= $(DV_JOBS)

.PHONY: sim-cov

sim-cov: $(DV_COV_SIM_BIN)

$(DV_COV_SIM_BIN): $(DV_FILE_LISTS) $(DV_RTL_SRC) $(DV_SIM_SRC) $(DV_SIM_HDR) $(DV_MODEL_SRC) $(DV_MODEL_HDR) dv/dv.mk
	@test -f $(DV_RTL_F) || { echo "dv.mk: missing $(DV_RTL_F)"; exit 1; }
	@mkdir -p $(DV_COV_OBJ_DIR) $(dir $(DV_COV_SIM_BIN))
	verilator $(subst -j $(DV_JOBS),-j $(DV_COV_JOBS),$(DV_VERILATOR_FLAGS)) $(DV_COV_FLAGS) \
		$(addprefix -f ,$(DV_FILE_LISTS)) --Mdir $(DV_COV_OBJ_DIR) \
		-CFLAGS "-std=c++17 -I$(abspath dv/sim) -I$(abspath $(DV_MODEL_DIR)) -I$(abspath sw)" \
		-o $(abspath $(DV_COV_SIM_BIN)) \
		$(abspath $(DV_SIM_SRC)) $(abspath $(DV_MODEL_SRC))
