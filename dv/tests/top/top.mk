TOP_BUILD := $(BUILD)/top
TOP_SEED ?= 1
TOP_BIN := $(TOP_BUILD)/prs_top_tests
TOP_CASES := apb commit capture_128 capture_512 capture_dec2 capture_dec4 capture_blank \
  sizes drain framing resets fullrate pipeline ecc ecc_double overrun
TOP_CASES += ecc_front ecc_front_delay ecc_front_buffers ecc_doppler ecc_doppler_ct ecc_doppler_buffers \
  ecc_dfft_delay ecc_dfft_delay_mid ecc_dfft_delay_long ecc_cfar ecc_cfar_lines ecc_cfar_buffers ecc_angle \
  ecc_angle_acc ecc_table_iq ecc_table_windows ecc_table_cal ecc_shadow ecc_absent ecc_multi errpair inflight \
  watermark watermark_short reset_edges
TOP_CASES += chirp_timeout watchdog abort_doppler abort_beam abort_pair gap_midchirp timing_rule commit_frame_passed \
  ecc_data_rfft ecc_data_cube ecc_data_dfft ecc_data_cfar ecc_data_angle ecc_data_post
TOP_CASES += abort_capture abort_overrun abort_process abort_watchdog
TOP_CASES += ready_powerup
TOP_CASES += inflight_worst inflight_timing ecc_cfar_fold ecc_cfar_band ecc_cfar_band_double ecc_same_cycle \
  errpair_sources ecc_dfft_delay_stage2
TOP_CASES += safety_band safety_vec safety_acc safety_dfft_dly safety_steer_reo safety_overrun_stall \
  safety_abort_reason safety_dwin_ct safety_rwin_dly safety_rfft_pair
TOP_CASES += cover_modes
TOP_CASES += regs_locks
TOP_CASES += meet_regs meet_commit_abort meet_axi_errors meet_no_half meet_enable meet_port_limit meet_ring_tail \
  meet_abort_order
TOP_CASES += late_axi_error abort_at_close ring_same_settings abort_reason_late
TOP_CASES += meet_axi_frame_errors meet_no_half_at_frame meet_irq_clears
TOP_CASES += spec_log_frames spec_seq_bound spec_irq_head spec_commit_capture spec_table_iq_slots spec_table_cal_slots
TOP_CASES += late_close_doppler late_close_gather late_close_ring close_stray_beat ring_poison
TOP_CASES += ring_tail_check
TOP_CASES += close_refused
TOP_CASES += ecc_fifo_frame
TOP_CASES += ecc_fifo_marker ecc_fifo_detection fifo_queue ecc_fifo_queue
TOP_CASES += ing_reset_phase
TOP_CASES += core_reset_short
TOP_CASES += ecc_wbuf_capture ecc_wbuf_doppler ecc_wbuf_record

TOP_CPP := $(wildcard dv/tb/*.cpp) $(wildcard dv/tests/top/*.cpp) $(PRS_MODEL_SOURCES)
TOP_HEADERS := $(wildcard dv/tb/*.h) $(wildcard dv/tests/top/*.h) $(PRS_MODEL_HEADERS)
TOP_OBJS := $(patsubst %.cpp,$(TOP_BUILD)/o/%.o,$(filter-out $(PRS_MODEL_SOURCES),$(TOP_CPP)))
TOP_INCLUDES := -I$(CURDIR)/dv/model -I$(CURDIR)/include -I$(CURDIR)/dv/tb -I$(CURDIR)/dv/tests/top

# The case files do little work per cycle, so they are compiled at -O1: the harness built in 99 CPU seconds
# against 141 at -O2, and ecc_table_windows ran as fast. Most of the rest was the parse of the bench header
# and of what it includes, so the case files share it precompiled.
TOP_PCH := $(TOP_BUILD)/pch/top_pch.h
$(TOP_BUILD)/o/dv/tests/top/%.o: TOP_CASE_OPT := -O1 -Winvalid-pch -include $(TOP_PCH)
$(filter $(TOP_BUILD)/o/dv/tests/top/%,$(TOP_OBJS)): $(TOP_PCH).gch

# The header is compiled with the flags of the case files, or the compiler ignores it and reads the text
# header instead. It is built from a header of its own that includes the bench header, because a header
# compiled on its own takes its #pragma once for a mistake.
$(TOP_PCH).gch: $(TOP_HEADERS) $(VTOP_STAMP)
	mkdir -p $(dir $@)
	echo '#include "top_bench.h"' > $(TOP_PCH)
	$(CXX) $(VTOP_CXXFLAGS) -O1 $(TOP_INCLUDES) -x c++-header -o $@ $(TOP_PCH)

$(TOP_BUILD)/o/%.o: %.cpp $(TOP_HEADERS) $(VTOP_STAMP)
	mkdir -p $(dir $@)
	$(CXX) $(VTOP_CXXFLAGS) $(TOP_CASE_OPT) $(TOP_INCLUDES) -c -o $@ $<

$(TOP_BIN): $(TOP_OBJS) $(PRS_MODEL_LIB) $(VTOP_STAMP)
	$(CXX) -o $@ $(TOP_OBJS) $(PRS_MODEL_LIB) $(VTOP_LIBS) $(VTOP_LDLIBS)

.PHONY: build-top $(addprefix test-top-,$(TOP_CASES))

TOP_BUILD_ONCE = $(VTOP_ONCE) && mkdir -p $(TOP_BUILD) && flock $(TOP_BUILD).lock $(MAKE) --no-print-directory $(TOP_BIN)

build-top:
	$(TOP_BUILD_ONCE)

# TOP_OPTS passes case options, for example TOP_OPTS="--opt all=1" for the long version of one case
$(addprefix test-top-,$(TOP_CASES)): test-top-%:
	$(TOP_BUILD_ONCE)
	timeout 1200 $(TOP_BIN) --case $* --seed $(TOP_SEED) $(TOP_OPTS)

TEST_TARGETS += $(addprefix test-top-,$(TOP_CASES))

# the requirements' full-rate capture (8 transmitters, 32 loops) takes longer than the test budget
.PHONY: fullrate
fullrate:
	$(MAKE) --no-print-directory build-top
	timeout 7200 $(TOP_BIN) --case fullrate_overlap --seed $(TOP_SEED)

# double-bit into range FFT delay lines at 1,024 points, where every line holds samples; one victim frame takes
# about 300,000 core cycles, so the case runs outside CI. Five delay-line instances per run from first
# (TOP_OPTS="--opt first=5"); the 20 lines take four runs
.PHONY: ecc-rfft-1024
ecc-rfft-1024:
	$(MAKE) --no-print-directory build-top
	timeout 7200 $(TOP_BIN) --case ecc_rfft_1024 --seed $(TOP_SEED) $(TOP_OPTS)

# double-bit injection into every instance of the RAM table, one group of RAMs per run
ECC_SWEEP_GROUPS ?= front doppler dfft_dly_stage0 dfft_dly_stage1 dfft_dly_stage2 dfft_dly_stage3 cfar fold band \
  vec acc angle_buffers tables shadow steer_reo
# then the ECC cases whose CI runs take a sample of their sites or a shorter frame after the victim, each whole
ECC_FULL_CASES ?= ecc_front ecc_front_delay ecc_front_buffers ecc_doppler ecc_doppler_ct ecc_doppler_buffers \
  ecc_dfft_delay ecc_dfft_delay_mid ecc_dfft_delay_stage2 ecc_dfft_delay_long ecc_cfar ecc_cfar_lines ecc_cfar_buffers \
  ecc_cfar_band ecc_angle ecc_angle_acc ecc_table_iq ecc_table_cal ecc_table_windows ecc_shadow ecc_absent \
  safety_dwin_ct safety_rwin_dly safety_rfft_pair
.PHONY: ecc-sweep
ecc-sweep:
	$(MAKE) --no-print-directory build-top
	status=0; for group in $(ECC_SWEEP_GROUPS); do \
	  timeout 14400 $(TOP_BIN) --case ecc_sweep --seed $(TOP_SEED) --opt group=$$group > $(TOP_BUILD)/ecc_sweep.$$group.log; \
	  result=$$?; echo "ecc_sweep $$group: exit $$result"; grep -E '^FAIL|passed' $(TOP_BUILD)/ecc_sweep.$$group.log; \
	  [ $$result = 0 ] || status=1; \
	done; \
	for name in $(ECC_FULL_CASES); do \
	  timeout 7200 $(TOP_BIN) --case $$name --seed $(TOP_SEED) --opt all=1 > $(TOP_BUILD)/$$name.all.log; \
	  result=$$?; echo "$$name --opt all=1: exit $$result"; grep -E '^FAIL|passed' $(TOP_BUILD)/$$name.all.log; \
	  [ $$result = 0 ] || status=1; \
	done; exit $$status

# the abort matrix over more seeds than CI runs
ABORT_SEEDS ?= 2 3 4 5 6 7 8 9
.PHONY: abort-sweep
abort-sweep:
	$(MAKE) --no-print-directory build-top
	status=0; for seed in $(ABORT_SEEDS); do for name in abort_capture abort_overrun abort_process abort_watchdog; do \
	  timeout 1800 $(TOP_BIN) --case $$name --seed $$seed --opt all=1 > $(TOP_BUILD)/$$name.$$seed.log; result=$$?; \
	  grep -E '^FAIL|^    .*(pass|FAIL)$$|passed' $(TOP_BUILD)/$$name.$$seed.log; [ $$result = 0 ] || status=1; \
	done; done; exit $$status

# the ingress reset placed at more instants and phases than CI takes, 36 resets per seed
ING_RESET_SEEDS ?= 1 2 3 4
.PHONY: ing-reset-sweep
ing-reset-sweep:
	$(MAKE) --no-print-directory build-top
	status=0; for seed in $(ING_RESET_SEEDS); do \
	  timeout 3600 $(TOP_BIN) --case ing_reset_phase --seed $$seed --opt all=1 > $(TOP_BUILD)/ing_reset_phase.$$seed.log; \
	  result=$$?; echo "ing_reset_phase seed $$seed: exit $$result"; \
	  grep -E '^FAIL|^  [0-9]+ resets|passed' $(TOP_BUILD)/ing_reset_phase.$$seed.log; [ $$result = 0 ] || status=1; \
	done; exit $$status

# the other cases whose CI runs take a sample of a sweep or leave out a leading frame, each run whole, and
# capture_1024, whose frame CI runs inside sizes
TOP_LONG_CASES ?= commit framing errpair commit_frame_passed timing_rule safety_band safety_vec capture_1024 \
  meet_axi_frame_errors ecc_multi errpair_sources safety_steer_reo spec_table_iq_slots spec_table_cal_slots \
  late_close_doppler late_close_gather late_close_ring close_stray_beat close_refused fifo_queue inflight_worst \
  inflight_timing ready_powerup safety_overrun_stall safety_abort_reason ring_poison safety_acc
.PHONY: top-long
top-long:
	$(MAKE) --no-print-directory build-top
	status=0; for name in $(TOP_LONG_CASES); do \
	  timeout 7200 $(TOP_BIN) --case $$name --seed $(TOP_SEED) --opt all=1 > $(TOP_BUILD)/$$name.all.log; \
	  result=$$?; echo "$$name --opt all=1: exit $$result"; grep -E '^FAIL|passed' $(TOP_BUILD)/$$name.all.log; \
	  [ $$result = 0 ] || status=1; \
	done; exit $$status
