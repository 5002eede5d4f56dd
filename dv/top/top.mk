TOP_BUILD := $(BUILD)/top
TOP_LAYOUT_BUILD := $(BUILD)/top-layout
TOP_SOURCES := $(wildcard dv/top/*.cpp dv/model/*.cpp)
TOP_DEPENDS := $(wildcard dv/top/*.cpp dv/top/*.h dv/model/*.cpp dv/model/*.h) $(shell cat $(FULL_F)) $(shell cat $(CHECK_F))
TOP_CFLAGS := -std=c++17 -O2 -I$(CURDIR)/dv/top -I$(CURDIR)/dv/model
TOP_LAYOUT_CFLAGS := $(TOP_CFLAGS) -DASK_NUM_PORTS=1 -DASK_ALLOCS_PER_PORT=256 -DASK_NUM_POLICERS=512 -DASK_NUM_CELLS=1024
TOP_RUN = dv/run_test.sh $(RESULTS) $@ $<

TOP_TESTS += top-regs top-regs-rinit
TOP_TESTS += top-line-rate top-line-rate-one-context
TOP_TESTS += top-policer-rewrite top-tags top-errors top-truncation top-uplink top-uplink-rate top-reset
TOP_TESTS += top-random-1 top-random-2 top-random-config-3 top-random-rinit-4
TOP_TESTS += top-layout-regs top-layout-random
TOP_TESTS += top-commit-policer top-commit-uplink-rate

.PHONY: top-build top-layout-build

$(TOP_BUILD)/Vtop: $(TOP_DEPENDS)
	$(SIM_VERILATE) $(SIM_FLAGS) -j $(JOBS) -Mdir $(TOP_BUILD) -o Vtop --top-module ask_top -f $(FULL_F) -f $(CHECK_F) $(TOP_SOURCES) -CFLAGS "$(TOP_CFLAGS)"

$(TOP_LAYOUT_BUILD)/Vtop: $(TOP_DEPENDS) $(LAYOUT_F)
	$(SIM_VERILATE) $(SIM_FLAGS) -j $(JOBS) -Mdir $(TOP_LAYOUT_BUILD) -o Vtop --top-module ask_top -f $(LAYOUT_F) -f $(CHECK_F) $(TOP_SOURCES) -CFLAGS "$(TOP_LAYOUT_CFLAGS)"

top-build: $(TOP_BUILD)/Vtop
top-layout-build: $(TOP_LAYOUT_BUILD)/Vtop

top-regs: $(TOP_BUILD)/Vtop
	$(TOP_RUN) +test=regs +seed=1
top-regs-rinit: $(TOP_BUILD)/Vtop
	$(TOP_RUN) +test=regs +seed=2 $(call SIM_RANDOM_INIT,2)
top-line-rate: $(TOP_BUILD)/Vtop
	$(TOP_RUN) +test=line_rate +seed=1
top-line-rate-one-context: $(TOP_BUILD)/Vtop
	$(TOP_RUN) +test=line_rate_one_context +seed=1
top-policer-rewrite: $(TOP_BUILD)/Vtop
	$(TOP_RUN) +test=policer_rewrite +seed=1
top-tags: $(TOP_BUILD)/Vtop
	$(TOP_RUN) +test=tags +seed=1
top-errors: $(TOP_BUILD)/Vtop
	$(TOP_RUN) +test=errors +seed=1
top-truncation: $(TOP_BUILD)/Vtop
	$(TOP_RUN) +test=truncation +seed=1
top-uplink: $(TOP_BUILD)/Vtop
	$(TOP_RUN) +test=uplink +seed=1
top-uplink-rate: $(TOP_BUILD)/Vtop
	$(TOP_RUN) +test=uplink_rate +seed=1
top-reset: $(TOP_BUILD)/Vtop
	$(TOP_RUN) +test=reset +seed=1 $(call SIM_RANDOM_INIT,5)
top-random-1: $(TOP_BUILD)/Vtop
	$(TOP_RUN) +test=random +seed=1
top-random-2: $(TOP_BUILD)/Vtop
	$(TOP_RUN) +test=random +seed=2
top-random-config-3: $(TOP_BUILD)/Vtop
	$(TOP_RUN) +test=random_config +seed=3
top-random-rinit-4: $(TOP_BUILD)/Vtop
	$(TOP_RUN) +test=random_config +seed=4 $(call SIM_RANDOM_INIT,4)
top-layout-regs: $(TOP_LAYOUT_BUILD)/Vtop
	$(TOP_RUN) +test=regs +seed=1
top-layout-random: $(TOP_LAYOUT_BUILD)/Vtop
	$(TOP_RUN) +test=random_short +seed=5 $(call SIM_RANDOM_INIT,5)
top-commit-policer: $(TOP_BUILD)/Vtop
	$(TOP_RUN) +test=commit_policer +seed=1
top-commit-uplink-rate: $(TOP_BUILD)/Vtop
	$(TOP_RUN) +test=commit_uplink_rate +seed=1
