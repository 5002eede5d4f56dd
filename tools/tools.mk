# Commands of the simulator, synthesis, layout and equivalence tools.

SIM_VERILATE := poppy verilate
SIM_FLAGS := --cc --exe --build --assert --x-assign unique --x-initial unique -O2 -Wno-fatal
SIM_RANDOM_INIT = +verilator+rand+reset+2 +verilator+seed+$(1)

ELAB_BLACKBOXES := $(foreach m,$(RAM_MACROS),--blackbox $(m) --ours rtl/ram/macros/$(m).sv)

.PHONY: elab-full elab-layout print-tools

elab-full:
	gatesyn lint --top ask_top --rules chip --no-latches $(ELAB_BLACKBOXES) -f $(FULL_F)

elab-layout:
	gatesyn lint --top ask_top --rules chip --no-latches $(ELAB_BLACKBOXES) -f $(LAYOUT_F)

print-tools:
	@echo poppy gatesyn
