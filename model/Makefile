# Protocol models, checked with rumur outside CI. Each check prints PASS or
# FAIL; a check that does not finish within five minutes fails.

BUILD ?= $(abspath ../build/replay/model)
RUN = BUILD=$(BUILD) ./run_model.sh

CHECKS = protocol-data protocol-init protocol-live pipeline-tx pipeline-rx \
  counterexample-epoch counterexample-distance counterexample-distance-commit

.PHONY: all $(CHECKS) clean

# every check runs, and the target fails if any of them failed
all:
	@st=0; for c in $(CHECKS); do $(MAKE) --no-print-directory $$c || st=1; done; exit $$st

# safety with no link-down, four flits, reverse channel of one
protocol-data:
	@$(RUN) replay_protocol.m protocol-data pass DATA_LIMIT=4 MAX_DOWNS=0 RCH=1 CHECK_LIVENESS=false

# safety across one reset or init time-out
protocol-init:
	@$(RUN) replay_protocol.m protocol-init pass DATA_LIMIT=3 MAX_DOWNS=1 CHECK_LIVENESS=false

# a delivery is reachable from every state
protocol-live:
	@$(RUN) replay_protocol.m protocol-live pass DATA_LIMIT=3 MAX_DOWNS=0 CHECK_LIVENESS=true

pipeline-tx:
	@$(RUN) slot_pipeline.m pipeline-tx pass PART=1

pipeline-rx:
	@$(RUN) slot_pipeline.m pipeline-rx pass PART=2

# the variants must still fail
counterexample-epoch:
	@$(RUN) replay_protocol.m counterexample-epoch "ack beyond" DATA_LIMIT=2 MAX_DOWNS=1 EPOCH_RULE=false CHECK_LIVENESS=false

counterexample-distance:
	@$(RUN) replay_protocol.m counterexample-distance "needed flits are held or stored" DATA_LIMIT=0 MAX_DOWNS=0 DISTANCE_RULE=false HOLD_ROOM=1 ACK_COMMIT=false CHECK_LIVENESS=false

# the same fault with the ack at the commit point
counterexample-distance-commit:
	@$(RUN) replay_protocol.m counterexample-distance-commit "receiver never ahead of the sender" DATA_LIMIT=0 MAX_DOWNS=0 DISTANCE_RULE=false HOLD_ROOM=1 CHECK_LIVENESS=false

clean:
	rm -rf $(BUILD)
