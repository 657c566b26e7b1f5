# simulator, synthesis lint and their options; the rest of the build names no tool of these

SIM := poppy
SIM_VERSION_CMD := poppy --version

# Each run gets its share of the cores and builds on one thread fewer than it simulates on. A
# build thread beside a single simulating one only cost processor time, a third more on two cores.
SIM_THREADS ?= $(shell cores=$$(nproc); echo $$(( cores > $(JOBS) ? cores / $(JOBS) : 1 )))
SIM_BUILD_THREADS = $(shell echo $$(( $(SIM_THREADS) - 1 )))
SIM_CACHE_DIR = $(BUILD_DIR)/sim/cache
SIM_OPTIONS = --threads $(SIM_THREADS) --build-threads $(SIM_BUILD_THREADS) --cache $(SIM_CACHE_DIR)

# C models are compiled once into a library that the runs load. Given as sources, they would be
# compiled again for every run, in a scratch folder of the working directory.
# $(call sim_model_build,LIBRARY,SOURCES) writes LIBRARY.so, and $(call sim_model_load,LIBRARY)
# loads it.
SIM_DPI_INCLUDE = $(shell verilator --getenv VERILATOR_ROOT)/include/vltstd
sim_model_build = cc -O1 -shared -fPIC -Iinclude -I$(SIM_DPI_INCLUDE) -o $(1).$$$$.so $(2) && mv -f $(1).$$$$.so $(1).so
sim_model_load = -sv_lib $(1)

SIM_MODEL = $(BUILD_DIR)/sim/edg_model
SIM_MODEL_LIB = $(SIM_MODEL).so

$(SIM_MODEL_LIB): $(TB_C_SOURCES) $(wildcard dv/model/*.h) include/edg_regs.h
	@mkdir -p $(@D)
	$(call sim_model_build,$(SIM_MODEL),$(TB_C_SOURCES))

# one run: $(call sim_run,FILE_LIST_ARGUMENTS,EXTRA_ARGUMENTS,TOP,SEED,PLUSARGS)
sim_run = poppy sim $(SIM_OPTIONS) $(1) $(2) --top $(3) --seed $(4) $(5)
SIM_FILE_LIST_FLAG := -f

# random start state for the design under test
sim_random_state = --two-state=random:$(1) --two-state-module $(2)

# the runner fills {seed}, {params} and {plusargs} itself
SIM_TEST_TEMPLATE = poppy sim $(SIM_OPTIONS) -f dv/tb/tb.f -f rtl/checkers.f $(call sim_model_load,$(SIM_MODEL)) --top tb_edg --seed {seed} --two-state=random:{seed} --two-state-module edg_top {params} {plusargs}
SIM_PARAM_FORMAT = -G{name}={value}

# a line of an error, a fatal error or a failed assertion in a run's output
SIM_ERROR_LINE := ^(ERROR|FATAL): |^poppy: error

# chip rules: no latch, loop, undriven or multiply driven net
ELAB_CHECK = gatesyn lint --rules chip --no-latches --top edg_top -f rtl/edg.f
