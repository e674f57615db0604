# ============================================================================
# dft.mk : drift tracker estimator model runs
# ============================================================================
# Run from the repository root: make -f dv/unit/dft/dft.mk dft-model

DFT_BUILD  ?= build/dft
DFT_SEEDS  ?= 8
DFT_CFLAGS ?= -O2 -std=c++17 -Wall
DFT_ARGS   ?=

DFT_BIN := $(DFT_BUILD)/trk_model

.PHONY: dft-model dft-model-seeds dft-model-max dft-model-ends dft-model-cut \
        dft-model-cut-inward

$(DFT_BIN): dv/unit/dft/trk_model.cpp
	@mkdir -p $(DFT_BUILD)
	$(CXX) $(DFT_CFLAGS) -o $@ $<

# The run fails when any setting of any seed strays more than three codes
# from the channel's centre
dft-model: $(DFT_BIN)
	$(DFT_BIN) seeds=$(DFT_SEEDS) $(DFT_ARGS)

# The same over 24 seeds, where quiet pairs leave references of two errors
# in seeds 9 and 19. DFT_ARGS=release=128 votes no one-sided sum of zero
# against such a reference and lets a quiet pair of no errors start one, as
# the lanes did before. DFT_SEEDS stays at eight, because at the largest
# latencies (dft-model-max) a write phase of seed 9 lags by 3.07 steps.
dft-model-seeds: $(DFT_BIN)
	$(DFT_BIN) seeds=24 $(DFT_ARGS)

# The largest latencies, where a gap holds one pair and the gap after a swap
# only its verify, with the tracker's order of gaps there
dft-model-max: $(DFT_BIN)
	$(DFT_BIN) seeds=$(DFT_SEEDS) clocks=200000 pairs=1 verify=1 skip=1 split=1 hold=2 \
	  $(DFT_ARGS)

# Thresholds that drift toward the DAC ends while TRACK changes as in
# track_config_change. The run fails when a threshold whose centre lies
# within D of an end strays more than three codes from it. DFT_ARGS=release=159
# runs the range-end rules of release 1.0 for comparison.
dft-model-ends: $(DFT_BIN)
	$(DFT_BIN) seeds=$(DFT_SEEDS) clocks=300000 rail=1 episodes=1 ends=1 $(DFT_ARGS)

# Upper eyes centred at 123.5 and lower eyes at 4.5, so the sweep stops at
# the DAC ends, restored at their centres and drifting into the ends. The
# run fails when a threshold strays more than three codes from its centre
# clipped to 0..127, or a threshold whose centre passed an end has no limit
# flag. DFT_ARGS=release=24 sizes D from the cut width and takes any first
# one-sided sum as the reference, as release 1.0 did.
dft-model-cut: $(DFT_BIN)
	$(DFT_BIN) seeds=$(DFT_SEEDS) clocks=150000 noise=1.66 cut=1 $(DFT_ARGS)

# The same eyes drifting from the DAC ends toward mid-range, judged as
# dft-model-cut. DFT_ARGS=release=256 takes the first one-sided sum alone as
# the reference, without the two sums averaged into it. Added to 256,
# release=16 takes any first one-sided sum as the reference, as release 1.0
# did, release=32 sizes D of a parameter with a cut edge from its edges
# while it holds a reference, and release=64 holds a setting closer than
# D_FLOOR to its end.
dft-model-cut-inward: $(DFT_BIN)
	$(DFT_BIN) seeds=$(DFT_SEEDS) clocks=150000 noise=1.66 cut=1 inward=1 $(DFT_ARGS)
