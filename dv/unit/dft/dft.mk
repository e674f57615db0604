# ============================================================================
# dft.mk : drift tracker estimator model runs
# ============================================================================
# Run from the repository root: make -f dv/unit/dft/dft.mk dft-model

DFT_BUILD  ?= build/dft
DFT_SEEDS  ?= 8
DFT_CFLAGS ?= -O2 -std=c++17 -Wall
DFT_ARGS   ?=

DFT_BIN := $(DFT_BUILD)/trk_model

.PHONY: dft-model

$(DFT_BIN): dv/unit/dft/trk_model.cpp
	@mkdir -p $(DFT_BUILD)
	$(CXX) $(DFT_CFLAGS) -o $@ $<

# The run fails when any setting of any seed strays more than three codes
# from the channel's centre
dft-model: $(DFT_BIN)
	$(DFT_BIN) seeds=$(DFT_SEEDS) $(DFT_ARGS)
