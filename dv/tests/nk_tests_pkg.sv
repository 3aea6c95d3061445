// Top-level tests, chosen by name
package nk_tests_pkg;
  import nk_pkg::*;
  import nk_tb_pkg::*;

  `include "nk_test_lib.svh"
  `include "test_smoke.svh"
  `include "test_latency.svh"
  `include "test_random_traffic.svh"
  `include "test_errors.svh"
  `include "test_b2b.svh"
  `include "test_window_commit.svh"
  `include "test_reg_collision.svh"
  `include "test_doorbell_order.svh"
  `include "test_mps_mismatch.svh"
  `include "test_link_down_cut.svh"
  `include "test_link_flap_full.svh"
  `include "test_resets.svh"
  `include "test_nullify_restore.svh"
  `include "test_np.svh"
  `include "test_read_bw.svh"
  `include "test_tracker.svh"
  `include "test_tracker_targets.svh"
  `include "test_containment.svh"
  `include "test_order.svh"
  `include "test_contain_flush.svh"
  `include "test_tag_reuse.svh"
  `include "test_msix_mask.svh"
  `include "test_expiry_fair.svh"
  `include "test_expiry_order.svh"
  `include "test_cov_paths.svh"
  `include "test_window0_flat.svh"
  `include "test_tag_bound.svh"
  `include "test_msix_rewrite.svh"
  `include "test_err_flood.svh"
  `include "test_contain_exit.svh"
  `include "test_reset_sweep.svh"
  `include "test_contain_drops.svh"
  `include "test_err_ranking.svh"
  `include "test_contain_race.svh"
  `include "test_contain_drain_ovf.svh"
  `include "test_contain_crec.svh"
  `include "test_prefix.svh"
  `include "test_guests.svh"
  `include "test_guest_park.svh"
  `include "test_binmap_slot_wait.svh"
  `include "test_guest_targets.svh"
  `include "test_table_boundary.svh"
  `include "test_meeting_cases.svh"
  `include "test_dr1_beats.svh"
  `include "test_link_first_cycle.svh"
  `include "test_reset_first_cycle.svh"
  `include "test_reset_short_trk.svh"
  `include "test_reset_short_np.svh"
  `include "test_cov_guests.svh"
  `include "test_irq_edges.svh"
  `include "test_x16_lib.svh"
  `include "test_x16_corners.svh"
  `include "test_x16_reviews.svh"
  `include "test_x16_targets.svh"
  `include "test_x16_cover.svh"
  `include "test_fwd_headers.svh"

  function automatic nk_test create(string name, nk_env env);
    test_guests guests_test;
    test_meeting_cases meeting_test;
    test_guest_contain guest_contain_test;
    test_guest_park guest_park_test;
    test_binmap_slot_wait binmap_slot_wait_test;
    test_guest_tput guest_tput_test;
    test_guest_drain guest_drain_test;
    test_cov_guests cov_guests_test;
    test_smoke smoke_test;
    test_latency latency_test;
    test_random_traffic random_traffic_test;
    test_errors errors_test;
    test_b2b b2b_test;
    test_window_commit window_commit_test;
    test_reg_collision reg_collision_test;
    test_doorbell_order doorbell_order_test;
    test_mps_mismatch mps_mismatch_test;
    test_link_down_cut link_down_cut_test;
    test_link_flap_full link_flap_full_test;
    test_resets resets_test;
    test_nullify_restore nullify_restore_test;
    test_np np_test;
    test_np_timeout np_timeout_test;
    test_read_bw read_bw_test;
    test_tracker tracker_test;
    test_tracked_tput tracked_tput_test;
    test_drain_time drain_time_test;
    test_contain_release contain_release_test;
    test_contain_race contain_race_test;
    test_queued_read queued_read_test;
    test_order order_test;
    test_contain_flush contain_flush_test;
    test_contain_retire contain_retire_test;
    test_contain_quarantine contain_quarantine_test;
    test_contain_long_write contain_long_write_test;
    test_tag_reuse tag_reuse_test;
    test_msix_mask msix_mask_test;
    test_expiry_fair expiry_fair_test;
    test_expiry_order expiry_order_test;
    test_cov_paths cov_paths_test;
    test_window0_flat window0_flat_test;
    test_tag_bound tag_bound_test;
    test_msix_rewrite msix_rewrite_test;
    test_err_flood err_flood_test;
    test_contain_exit contain_exit_test;
    test_reset_sweep reset_sweep_test;
    test_contain_drops contain_drops_test;
    test_err_ranking err_ranking_test;
    test_contain_drain_ovf contain_drain_ovf_test;
    test_contain_crec_ovf contain_crec_ovf_test;
    test_prefix prefix_test;
    test_table_boundary table_boundary_test;
    test_dr1_beats dr1_beats_test;
    test_link_first_cycle link_first_cycle_test;
    test_reset_first_cycle reset_first_cycle_test;
    test_reset_short_trk reset_short_trk_test;
    test_reset_short_np reset_short_np_test;
    test_tracked_link_cut tracked_link_cut_test;
    test_x16_corners x16_corners_test;
    test_x16_reviews x16_reviews_test;
    test_x16_latency x16_latency_test;
    test_x16_two_starts x16_two_starts_test;
    test_x16_tracked_tput x16_tracked_tput_test;
    test_x16_small_tracked x16_small_tracked_test;
    test_x16_drain x16_drain_test;
    test_x16_read_bw x16_read_bw_test;
    test_cut_storm cut_storm_test;
    test_irq_repeat irq_repeat_test;
    test_irq_stream irq_stream_test;
    test_x16_cover x16_cover_test;
    test_fwd_headers fwd_headers_test;
    case (name)
      "smoke": begin
        smoke_test = new(name, env);
        return smoke_test;
      end
      "latency": begin
        latency_test = new(name, env);
        return latency_test;
      end
      "random_traffic": begin
        random_traffic_test = new(name, env);
        return random_traffic_test;
      end
      "errors": begin
        errors_test = new(name, env);
        return errors_test;
      end
      "b2b": begin
        b2b_test = new(name, env);
        return b2b_test;
      end
      "window_commit": begin
        window_commit_test = new(name, env);
        return window_commit_test;
      end
      "reg_collision": begin
        reg_collision_test = new(name, env);
        return reg_collision_test;
      end
      "doorbell_order": begin
        doorbell_order_test = new(name, env);
        return doorbell_order_test;
      end
      "mps_mismatch": begin
        mps_mismatch_test = new(name, env);
        return mps_mismatch_test;
      end
      "link_down_cut": begin
        link_down_cut_test = new(name, env);
        return link_down_cut_test;
      end
      "dr1_beats": begin
        dr1_beats_test = new(name, env);
        return dr1_beats_test;
      end
      "link_first_cycle": begin
        link_first_cycle_test = new(name, env);
        return link_first_cycle_test;
      end
      "reset_first_cycle": begin
        reset_first_cycle_test = new(name, env);
        return reset_first_cycle_test;
      end
      "reset_short_trk": begin
        reset_short_trk_test = new(name, env);
        return reset_short_trk_test;
      end
      "reset_short_np": begin
        reset_short_np_test = new(name, env);
        return reset_short_np_test;
      end
      "tracked_link_cut": begin
        tracked_link_cut_test = new(name, env);
        return tracked_link_cut_test;
      end
      "link_flap_full": begin
        link_flap_full_test = new(name, env);
        return link_flap_full_test;
      end
      "resets": begin
        resets_test = new(name, env);
        return resets_test;
      end
      "nullify_restore": begin
        nullify_restore_test = new(name, env);
        return nullify_restore_test;
      end
      "np": begin
        np_test = new(name, env);
        return np_test;
      end
      "np_timeout": begin
        np_timeout_test = new(name, env);
        return np_timeout_test;
      end
      "read_bw": begin
        read_bw_test = new(name, env);
        return read_bw_test;
      end
      "tracker": begin
        tracker_test = new(name, env);
        return tracker_test;
      end
      "tracked_tput": begin
        tracked_tput_test = new(name, env);
        return tracked_tput_test;
      end
      "drain_time": begin
        drain_time_test = new(name, env);
        return drain_time_test;
      end
      "contain_race": begin
        contain_race_test = new(name, env);
        return contain_race_test;
      end
      "contain_release": begin
        contain_release_test = new(name, env);
        return contain_release_test;
      end
      "queued_read": begin
        queued_read_test = new(name, env);
        return queued_read_test;
      end
      "order": begin
        order_test = new(name, env);
        return order_test;
      end
      "contain_flush": begin
        contain_flush_test = new(name, env);
        return contain_flush_test;
      end
      "contain_retire": begin
        contain_retire_test = new(name, env);
        return contain_retire_test;
      end
      "contain_quarantine": begin
        contain_quarantine_test = new(name, env);
        return contain_quarantine_test;
      end
      "contain_long_write": begin
        contain_long_write_test = new(name, env);
        return contain_long_write_test;
      end
      "tag_reuse": begin
        tag_reuse_test = new(name, env);
        return tag_reuse_test;
      end
      "msix_mask": begin
        msix_mask_test = new(name, env);
        return msix_mask_test;
      end
      "expiry_fair": begin
        expiry_fair_test = new(name, env);
        return expiry_fair_test;
      end
      "expiry_order": begin
        expiry_order_test = new(name, env);
        return expiry_order_test;
      end
      "cov_paths": begin
        cov_paths_test = new(name, env);
        return cov_paths_test;
      end
      "window0_flat": begin
        window0_flat_test = new(name, env);
        return window0_flat_test;
      end
      "tag_bound": begin
        tag_bound_test = new(name, env);
        return tag_bound_test;
      end
      "msix_rewrite": begin
        msix_rewrite_test = new(name, env);
        return msix_rewrite_test;
      end
      "err_flood": begin
        err_flood_test = new(name, env);
        return err_flood_test;
      end
      "contain_exit": begin
        contain_exit_test = new(name, env);
        return contain_exit_test;
      end
      "reset_sweep": begin
        reset_sweep_test = new(name, env);
        return reset_sweep_test;
      end
      "contain_drops": begin
        contain_drops_test = new(name, env);
        return contain_drops_test;
      end
      "err_ranking": begin
        err_ranking_test = new(name, env);
        return err_ranking_test;
      end
      "contain_drain_ovf": begin
        contain_drain_ovf_test = new(name, env);
        return contain_drain_ovf_test;
      end
      "contain_crec_ovf": begin
        contain_crec_ovf_test = new(name, env);
        return contain_crec_ovf_test;
      end
      "prefix": begin
        prefix_test = new(name, env);
        return prefix_test;
      end
      "guests": begin
        guests_test = new(name, env);
        return guests_test;
      end
      "meeting_cases": begin
        meeting_test = new(name, env);
        return meeting_test;
      end
      "guest_contain": begin
        guest_contain_test = new(name, env);
        return guest_contain_test;
      end
      "guest_park": begin
        guest_park_test = new(name, env);
        return guest_park_test;
      end
      "binmap_slot_wait": begin
        binmap_slot_wait_test = new(name, env);
        return binmap_slot_wait_test;
      end
      "guest_tput": begin
        guest_tput_test = new(name, env);
        return guest_tput_test;
      end
      "guest_drain": begin
        guest_drain_test = new(name, env);
        return guest_drain_test;
      end
      "table_boundary": begin
        table_boundary_test = new(name, env);
        return table_boundary_test;
      end
      "cov_guests": begin
        cov_guests_test = new(name, env);
        return cov_guests_test;
      end
      "x16_corners": begin
        x16_corners_test = new(name, env);
        return x16_corners_test;
      end
      "x16_reviews": begin
        x16_reviews_test = new(name, env);
        return x16_reviews_test;
      end
      "x16_latency": begin
        x16_latency_test = new(name, env);
        return x16_latency_test;
      end
      "x16_two_starts": begin
        x16_two_starts_test = new(name, env);
        return x16_two_starts_test;
      end
      "x16_tracked_tput": begin
        x16_tracked_tput_test = new(name, env);
        return x16_tracked_tput_test;
      end
      "x16_small_tracked": begin
        x16_small_tracked_test = new(name, env);
        return x16_small_tracked_test;
      end
      "x16_drain": begin
        x16_drain_test = new(name, env);
        return x16_drain_test;
      end
      "x16_read_bw": begin
        x16_read_bw_test = new(name, env);
        return x16_read_bw_test;
      end
      "cut_storm": begin
        cut_storm_test = new(name, env);
        return cut_storm_test;
      end
      "irq_repeat": begin
        irq_repeat_test = new(name, env);
        return irq_repeat_test;
      end
      "irq_stream": begin
        irq_stream_test = new(name, env);
        return irq_stream_test;
      end
      "x16_cover": begin
        x16_cover_test = new(name, env);
        return x16_cover_test;
      end
      "fwd_headers": begin
        fwd_headers_test = new(name, env);
        return fwd_headers_test;
      end
      default: return null;
    endcase
  endfunction
endpackage
