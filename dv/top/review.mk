TOP_TESTS += top-yellow-flood top-head-meets-admit top-runt-flood top-vlan-write-race

top-yellow-flood: $(TOP_BUILD)/Vtop
	$(TOP_RUN) +test=yellow_flood +seed=1
top-head-meets-admit: $(TOP_BUILD)/Vtop
	$(TOP_RUN) +test=head_meets_admit +seed=1
top-runt-flood: $(TOP_BUILD)/Vtop
	$(TOP_RUN) +test=runt_flood +seed=1
top-vlan-write-race: $(TOP_BUILD)/Vtop
	$(TOP_RUN) +test=vlan_write_race +seed=1
