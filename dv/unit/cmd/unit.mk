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
