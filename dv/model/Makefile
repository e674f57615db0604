# ============================================================================
# Makefile : update protocol model checks
# ============================================================================
BUILD ?= ../../build/model
CHECK := ./check.sh $(BUILD)

.PHONY: all models counterexamples clean

all: models counterexamples

# ----------------------------------------------------------------------------
# Shipped models, no error allowed
# ----------------------------------------------------------------------------
models:
	$(CHECK) upd_handshake
	$(CHECK) upd_pipeline

# ----------------------------------------------------------------------------
# One rule removed, its counterexample expected
# ----------------------------------------------------------------------------
counterexamples:
	$(CHECK) upd_handshake QUIET_WITHDRAW    'acknowledge fell before the retrain started'
	$(CHECK) upd_handshake QUIET_EVERY_FALL  'acknowledge fell before the retrain started'
	$(CHECK) upd_handshake TAIL_IGNORED      'release of a granted window flagged as a stray acknowledge'
	$(CHECK) upd_handshake VERIFY_FIRST      'rollback did not restore the code before the swap|window deadline reached with a legal controller'
	$(CHECK) upd_handshake SWAP_BYPASS       'live setting changed while a burst of its lane is in flight'
	$(CHECK) upd_handshake RETRAIN_DRAINS    'retrain engine started while a burst is in flight'
	$(CHECK) upd_handshake RETRAIN_WAITS_RFC 'controller command inside tRFC of a slice REF'
	$(CHECK) upd_pipeline  BUSY_FROM_DFI     'AFE code changed under a burst in flight'
	$(CHECK) upd_pipeline  HOLD_FULL         'burst reaches its pin inside the AFE settle time'
	$(CHECK) upd_pipeline  GAP_DEADLINE      'AFE code changed under a burst in flight|controller command before the AFE code change'
	$(CHECK) upd_pipeline  SETTLE_AT_AFE     'AFE code changed under a burst in flight'
	$(CHECK) upd_pipeline  PIN_HOLD_END      'AFE code changed under a burst in flight'
	$(CHECK) upd_pipeline  POS_AFTER_PI      'AFE code changed under a burst in flight'

clean:
	rm -rf $(BUILD)

