# Command processor unit tests

TEST_TARGETS += test-cmd-scoreboard test-cmd-flow test-cmd-rules

CMD_TB_SEEDS := 1 2 3

.PHONY: test-cmd test-cmd-scoreboard test-cmd-flow test-cmd-rules
test-cmd: test-cmd-scoreboard test-cmd-flow test-cmd-rules

# Hazard scoreboard against its own reference model
test-cmd-scoreboard:
	$(call hn_vbuild,cmd_scoreboard,tb_hn_cmd_scoreboard,-f dv/unit/cmd/tb_scoreboard.f)
	$(call hn_vrun,cmd_scoreboard,$(CMD_TB_SEEDS))

# Jobs, records, faults and the doorbell queue through the whole command processor
test-cmd-flow:
	$(call hn_vbuild,cmd_flow,tb_hn_cmd_flow,-f dv/unit/cmd/tb_flow.f)
	$(call hn_vrun,cmd_flow,$(CMD_TB_SEEDS))

# Validation rules of the decoder against a model of the legality rules
test-cmd-rules:
	$(call hn_vbuild,cmd_rules,tb_hn_cmd_rules,-f dv/unit/cmd/tb_rules.f)
	$(call hn_vrun,cmd_rules,$(CMD_TB_SEEDS))

# Register block against the register map
TEST_TARGETS += test-regs
REGS_TB_SEEDS := 1 2

.PHONY: test-regs
test-regs:
	$(call hn_vbuild,regs,tb_hn_regs,-f dv/unit/cmd/tb_regs.f)
	$(call hn_vrun,regs,$(REGS_TB_SEEDS))

# Records, semaphore polls, the fault sequence, write issue and the 2x2 route rules, unit by unit
TEST_TARGETS += test-cmd-units test-cmd-timestamp

CMD_UNITS_SIM := $(SIM_DIR)/cmd_units/sim_cmd_units
CMD_UNITS_SOURCES = $(wildcard rtl/hn_pkg.sv rtl/common/*.sv rtl/common/*.f rtl/common/sva/*.sv \
	rtl/mem/*.f rtl/cmd/*.sv rtl/cmd/*.f rtl/cmd/sva/*.sv dv/unit/cmd/tb_units.f dv/unit/cmd/tb_units.vlt dv/unit/cmd/tb_hn_cmd_units.sv)

$(CMD_UNITS_SIM): VSIM_OPT = $(VSIM_OPT_QUICK)
$(CMD_UNITS_SIM): $(CMD_UNITS_SOURCES) $(VSIM_STAMP)
	$(call hn_vbuild,cmd_units,tb_hn_cmd_units,-f dv/unit/cmd/tb_units.f)

result-test-cmd-units result-test-cmd-timestamp: $(CMD_UNITS_SIM)

.PHONY: test-cmd-units test-cmd-timestamp
test-cmd-units: $(CMD_UNITS_SIM)
	$(call hn_vrun,cmd_units,1,+case=all)

# Record timestamps across the carry from the low to the high half
test-cmd-timestamp: $(CMD_UNITS_SIM)
	$(call hn_vrun,cmd_timestamp,1,+case=timestamp,cmd_units)

# Match keys and fmap counts that the cluster sequencer derives from the cluster configuration
TEST_TARGETS += test-cluster-seq
CLUSTER_SEQ_TB_SEEDS := 1 2

.PHONY: test-cluster-seq
test-cluster-seq: VSIM_OPT = $(VSIM_OPT_QUICK)
test-cluster-seq:
	$(call hn_vbuild,cluster_seq,tb_hn_cluster_seq,-f dv/unit/cmd/tb_cluster_seq.f)
	$(call hn_vrun,cluster_seq,$(CLUSTER_SEQ_TB_SEEDS),+seed=$$seed)

# Descriptor and record addresses across ring and completion queue size writes
TEST_TARGETS += test-cmd-resize

.PHONY: test-cmd-resize
test-cmd-resize: VSIM_OPT = $(VSIM_OPT_QUICK)
test-cmd-resize:
	$(call hn_vbuild,cmd_resize,tb_hn_cmd_resize,-f dv/unit/cmd/tb_resize.f)
	$(call hn_vrun,cmd_resize,1)
