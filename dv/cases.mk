# TOP-LEVEL CASES
# dv/tests/cases/<case>.sh <dir> writes the case's stimulus and the model's
# expected beats to <dir>/stim.hex and <dir>/stim.exp, and a reset case also
# writes stim_post.hex and stim_post.exp for the events after its reset.
TOP_CASES += empty_event
TOP_CASES += single_muon
TOP_CASES += multi_muon
TOP_CASES += full_rate
TOP_CASES += fit_accuracy
TOP_CASES += back_to_back
TOP_CASES += mixed_layers_stall
STALL_SEED.mixed_layers_stall := 40217
TOP_CASES += lane_id_mismatch
TOP_CASES += lane_id_tie
TOP_CASES += skew8
TOP_CASES += skew9
TOP_CASES += crc_error
TOP_CASES += cand_cap
TOP_CASES += geo_banks
TOP_CASES += record_fifo_stall
TOP_CASES += random_init
TOP_CASES += overlap_stubs
TOP_CASES += equal_qpt_pair
TOP_CASES += phi_edge
TOP_CASES += qpt_edges
TOP_CASES += missing_lane_phase
TOP_CASES += late_lane_50
TOP_CASES += reset_mid_frame
TOP_CASES += reset_dp
TOP_CASES += reset_apb
TOP_CASES += apb_regs
TOP_CASES += apb_back_to_back
TOP_CASES += long_stall
TOP_CASES += qpt_tie
TOP_CASES += readout_cap_at
TOP_CASES += readout_cap_over
TOP_CASES += list_cap_at
TOP_CASES += list_cap_over
TOP_CASES += track_cap_at
TOP_CASES += track_cap_over
TOP_CASES += fit_full_load
TOP_CASES += fit_full_load_stall
STALL_SEED.fit_full_load_stall := 91813
TOP_CASES += en_traffic
TOP_CASES += relock_traffic
TOP_CASES += kf_sat_unselected
TOP_CASES += overlong_frame
TOP_CASES += lane_errors
TOP_CASES += reset_both
TOP_CASES += kf_saturation
TOP_CASES += en_stub_window
TOP_CASES += reset_apb_edges
TOP_CASES += reset_apb_write
TOP_CASES += fit_load_phases
TOP_CASES += next_event_fits
TOP_CASES += list_full
TOP_CASES += kf_sat_phi_edge
TOP_CASES += kf_sat_cot_edge
TOP_CASES += reset_dp_edges
TOP_CASES += reset_apb_mid_frame
TOP_CASES += reset_both_edges
TOP_CASES += reset_overlap
TOP_CASES += reset_dp_then_apb
TOP_CASES += lane_second_header
TOP_CASES += lane_reserved_bits
TOP_CASES += slot_unlock
TOP_CASES += relock_edge
TOP_CASES += relock_edge_skew
TOP_CASES += drop_run_256
TOP_CASES += drop_run_255

# SATURATED TRACK FIELDS
TOP_CASES += kf_sat_qpt
TOP_CASES += kf_sat_z0
TOP_CASES += kf_sat_gain_shift

# RESET RULES
TOP_CASES += reset_dp_counts
TOP_CASES += reset_dp_counts_before
TOP_CASES += reset_dp_counts_stubs
TOP_CASES += reset_dp_dropped
TOP_CASES += reset_dp_dropped_before
TOP_CASES += reset_dp_close
TOP_CASES += reset_dp_overflow
TOP_CASES += reset_dp_overflow_before
TOP_CASES += reset_dp_overflow_start
TOP_CASES += reset_dp_track_ovf
TOP_CASES += reset_dp_track_ovf_before
TOP_CASES += reset_dp_track_ovf_start
TOP_CASES += reset_dp_kf_sat
TOP_CASES += reset_dp_kf_sat_before
TOP_CASES += reset_dp_kf_sat_start
TOP_CASES += reset_dp_late_drop
TOP_CASES += reset_dp_late_drop_before
TOP_CASES += reset_apb_dropped
TOP_CASES += reset_both_dropped

# VERTEX
TOP_CASES += vtx_lone_bin
TOP_CASES += vtx_two_bins
TOP_CASES += vtx_range_ends_4
TOP_CASES += vtx_range_ends_6
TOP_CASES += vtx_equal_windows
TOP_CASES += vtx_sat
TOP_CASES += vtx_zero_weights
TOP_CASES += vtx_one_bin_24
TOP_CASES += vtx_shift_4
TOP_CASES += vtx_shift_5
TOP_CASES += vtx_shift_6
TOP_CASES += vtx_shift_7
TOP_CASES += vtx_shift_8
TOP_CASES += vtx_trunc
TOP_CASES += vtx_stalled
TOP_CASES += vtx_after_drop
TOP_CASES += vtx_full_rate
TOP_CASES += vtx_regs
TOP_CASES += vtx_reset_fill
TOP_CASES += vtx_reset_wait
TOP_CASES += vtx_reset_apb
TOP_CASES += vtx_weights_runs
top/vtx_full_rate: RUN_TIMEOUT := 900

# SMALL CONFIGURATION
SMALL_CASES += small_full_load
SMALL_CASES += small_fit_load

# Bend windows above the centre of the array (128), and at it
SMALL_CASES += small_bend_win_128
SMALL_CASES += small_bend_win_129
SMALL_CASES += small_bend_win_300
SMALL_CASES += small_bend_win_512
SMALL_CASES += small_bend_win_1023

CASE_DIR := build/tb/cases
CASE_INPUTS := $(wildcard model/*.py) dv/cases.mk dv/tests/reset_stim.sh dv/tests/event_counts.py

# Cases of 1,000 events run longer than the default limit.
top/full_rate top/cand_cap top/fit_full_load: RUN_TIMEOUT := 1800

define generated_case
STIM.$(1) := $(CASE_DIR)/$(1)/stim.hex
top/$(1): $(CASE_DIR)/$(1)/gen.ok
endef
$(foreach case,$(filter-out fit_accuracy,$(TOP_CASES)),$(eval $(call generated_case,$(case))))
$(foreach case,$(SMALL_CASES),$(eval top_small/$(case): $(CASE_DIR)/$(case)/gen.ok))

$(CASE_DIR)/%/gen.ok: dv/tests/cases/%.sh $(CASE_INPUTS)
	@mkdir -p $(@D); rm -f $@; \
	if bash dv/tests/cases/$*.sh $(@D) > $(@D)/gen.log 2>&1; then touch $@; \
	else echo "FAIL top/$* (stimulus generation, see $(@D)/gen.log)"; \
	  tail -n 3 $(@D)/gen.log | sed 's/^/  /'; exit 1; fi

# apb_back_to_back runs the script of apb_regs
$(CASE_DIR)/apb_back_to_back/gen.ok: dv/tests/cases/apb_regs.sh

# These run the script of another reset rule case
$(CASE_DIR)/reset_dp_counts_before/gen.ok: dv/tests/cases/reset_dp_counts.sh
$(CASE_DIR)/reset_dp_counts_stubs/gen.ok: dv/tests/cases/reset_dp_counts.sh
$(CASE_DIR)/reset_dp_dropped_before/gen.ok: dv/tests/cases/reset_dp_dropped.sh
$(CASE_DIR)/reset_dp_overflow_before/gen.ok: dv/tests/cases/reset_dp_overflow.sh
$(CASE_DIR)/reset_dp_overflow_start/gen.ok: dv/tests/cases/reset_dp_overflow.sh
$(CASE_DIR)/reset_dp_track_ovf_before/gen.ok: dv/tests/cases/reset_dp_track_ovf.sh
$(CASE_DIR)/reset_dp_track_ovf_start/gen.ok: dv/tests/cases/reset_dp_track_ovf.sh
$(CASE_DIR)/reset_dp_kf_sat_before/gen.ok: dv/tests/cases/reset_dp_kf_sat.sh
$(CASE_DIR)/reset_dp_kf_sat_start/gen.ok: dv/tests/cases/reset_dp_kf_sat.sh
$(CASE_DIR)/reset_dp_late_drop_before/gen.ok: dv/tests/cases/reset_dp_late_drop.sh
$(CASE_DIR)/reset_apb_dropped/gen.ok: dv/tests/cases/reset_dp_dropped.sh
$(CASE_DIR)/reset_both_dropped/gen.ok: dv/tests/cases/reset_dp_dropped.sh
$(CASE_DIR)/vtx_reset_wait/gen.ok: dv/tests/cases/vtx_reset_fill.sh
$(CASE_DIR)/relock_edge_skew/gen.ok: dv/tests/cases/relock_edge.sh
$(CASE_DIR)/drop_run_255/gen.ok: dv/tests/cases/drop_run_256.sh

# FIT ACCURACY
# "make test CASE=fit_accuracy STIM=build/mu.hex" runs the bench on that
# stimulus, writes build/mu_tracks.out and scores it with model/compare.py.
# Without STIM it uses a small generated sample.
FIT_STIM := $(or $(and $(filter fit_accuracy,$(CASE)),$(STIM)),$(CASE_DIR)/fit_accuracy/stim.hex)
FIT_BASE := $(basename $(FIT_STIM))

ifeq ($(FIT_STIM),$(CASE_DIR)/fit_accuracy/stim.hex)
FIT_INPUT := $(CASE_DIR)/fit_accuracy/gen.ok
else
FIT_INPUT := $(FIT_BASE).exp $(FIT_BASE).cnt
$(FIT_BASE).exp: $(FIT_STIM) $(CASE_INPUTS)
	@if ! $(PYTHON) model/mtf_model.py $< --out $@ > $(FIT_BASE)_model.log 2>&1; then \
	  echo "FAIL top/fit_accuracy (model on $<, see $(FIT_BASE)_model.log)"; rm -f $@; exit 1; fi
$(FIT_BASE).cnt: $(FIT_STIM) $(CASE_INPUTS)
	@if ! $(PYTHON) model/case_stim.py counts --stim $< > $@ 2> $(FIT_BASE)_counts.log; then \
	  echo "FAIL top/fit_accuracy (model counts on $<, see $(FIT_BASE)_counts.log)"; rm -f $@; exit 1; fi
endif

top/fit_accuracy: top-build $(FIT_INPUT)
	@if [ ! -f build/top/build.ok ]; then echo "FAIL top/fit_accuracy (tb_top build failed)"; exit 1; fi; \
	verdict=$$($(call run_bench,top/fit_accuracy,build/top/fit_accuracy.log,build/top/obj/Vtb_top $(SIM_ARGS) +case=fit_accuracy +stim=$(FIT_STIM))); \
	case "$$verdict" in PASS*) ;; *) echo "$$verdict"; exit 1 ;; esac; \
	log=build/top/fit_accuracy_compare.log; \
	if $(PYTHON) model/compare.py $(FIT_STIM) $(FIT_BASE)_tracks.out --double --print-misses > $$log 2>&1; \
	then echo "PASS top/fit_accuracy"; \
	else echo "FAIL top/fit_accuracy (model/compare.py, see $$log)"; tail -n 5 $$log | sed 's/^/  /'; exit 1; fi

# WIDE BUILD
# Each runs dv/tests/cases/wide_<case>.sh. The script of qpt_edges also checks
# on the model's beats that no track or header of the case is saturated.
WIDE_CASES += single_muon
WIDE_CASES += qpt_edges
WIDE_CASES += phi_edge
WIDE_CASES += outer_edge
WIDE_BENCH.outer_edge := phi_edge
WIDE_CASES += cand_cap
WIDE_BENCH.cand_cap := readout_cap_over
WIDE_CASES += full_rate
WIDE_CASES += fit_full_load
WIDE_SMALL_CASES += small_full_load

# Bend windows above the centre of the small wide array (256), and at it
WIDE_SMALL_CASES += small_bend_win_256
WIDE_SMALL_CASES += small_bend_win_257
WIDE_SMALL_CASES += small_bend_win_300
WIDE_SMALL_CASES += small_bend_win_512
WIDE_SMALL_CASES += small_bend_win_1023

# Every bend window case runs the same script
BEND_WIN_STIMS := $(filter small_bend_win_%,$(SMALL_CASES)) \
  $(addprefix wide_,$(filter small_bend_win_%,$(WIDE_SMALL_CASES)))
$(foreach case,$(BEND_WIN_STIMS),$(eval $(CASE_DIR)/$(case)/gen.ok: dv/tests/bend_win_stim.sh))
top_wide/full_rate top_wide/fit_full_load: RUN_TIMEOUT := 3600
