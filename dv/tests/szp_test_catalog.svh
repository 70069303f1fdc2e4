// Test selection by name

class szp_test_catalog;
  // The list name selects the test unless +scenario names another
  static function szp_test create(string name, szp_tb_env env);
    string scenario = name;
    void'($value$plusargs("scenario=%s", scenario));
    case (scenario)
      "accept_basic": begin
        szp_test_accept_basic test = new(env);
        return test;
      end
      "random_mix": begin
        szp_test_random_mix test = new(env);
        return test;
      end
      "static_rejects": begin
        szp_test_static_rejects test = new(env);
        return test;
      end
      "order_rules": begin
        szp_test_order_rules test = new(env);
        return test;
      end
      "exposure_rejects": begin
        szp_test_exposure_rejects test = new(env);
        return test;
      end
      "exec_reports": begin
        szp_test_exec_reports test = new(env);
        return test;
      end
      "framing_errors": begin
        szp_test_framing_errors test = new(env);
        return test;
      end
      "commit_boundary": begin
        szp_test_commit_boundary test = new(env);
        return test;
      end
      "lowered_limits": begin
        szp_test_lowered_limits test = new(env);
        return test;
      end
      "replace_fill_same_slot": begin
        szp_test_replace_fill_same_slot test = new(env);
        return test;
      end
      "replace_fill_race": begin
        szp_test_replace_fill_race test = new(env);
        return test;
      end
      "fill_after_cancel": begin
        szp_test_fill_after_cancel test = new(env);
        return test;
      end
      "same_slot_fill_limits": begin
        szp_test_same_slot_fill_limits test = new(env);
        return test;
      end
      "handle_reuse": begin
        szp_test_handle_reuse test = new(env);
        return test;
      end
      "positions_capacity": begin
        szp_test_positions_capacity test = new(env);
        return test;
      end
      "coid_churn": begin
        szp_test_coid_churn test = new(env);
        return test;
      end
      "instrument_eviction": begin
        szp_test_instrument_eviction test = new(env);
        return test;
      end
      "eviction_lookup": begin
        szp_test_eviction_lookup test = new(env);
        return test;
      end
      "eviction_chain_lookup": begin
        szp_test_eviction_chain_lookup test = new(env);
        return test;
      end
      "gate_cancel_exec_hold": begin
        szp_test_gate_cancel_exec_hold test = new(env);
        return test;
      end
      "positions_full_fill": begin
        szp_test_positions_full_fill test = new(env);
        return test;
      end
      "coid_capacity": begin
        szp_test_coid_capacity test = new(env);
        return test;
      end
      "coid_collide": begin
        szp_test_coid_collide test = new(env);
        return test;
      end
      "coid_stash": begin
        szp_test_coid_stash test = new(env);
        return test;
      end
      "positions_fill_stash": begin
        szp_test_positions_fill_stash test = new(env);
        return test;
      end
      "egress_backpressure": begin
        szp_test_egress_backpressure test = new(env);
        return test;
      end
      "reset_mid_traffic": begin
        szp_test_reset_mid_traffic test = new(env);
        return test;
      end
      "reference_prices": begin
        szp_test_reference_prices test = new(env);
        return test;
      end
      "epoch_wrap": begin
        szp_test_epoch_wrap test = new(env);
        return test;
      end
      "register_access": begin
        szp_test_register_access test = new(env);
        return test;
      end
      "throughput": begin
        szp_test_throughput test = new(env);
        return test;
      end
      "commit_audit_stall": begin
        szp_test_commit_audit_stall test = new(env);
        return test;
      end
      "commit_fourth_beat": begin
        szp_test_commit_fourth_beat test = new(env);
        return test;
      end
      "duplicate_coid": begin
        szp_test_duplicate_coid test = new(env);
        return test;
      end
      "table_capacity": begin
        szp_test_table_capacity test = new(env);
        return test;
      end
      "model_fill_during_replace", "model_cancel_rejected_after_fill",
          "model_replace_rejected_after_fill", "model_fill_overtakes_replaced",
          "model_generation_alias", "model_answer_after_venue_cancel", "model_answer_after_reuse",
          "model_fill_after_cancel", "model_fill_after_reuse", "model_replace_fill_undecided",
          "model_stage_before_boundary", "model_hold_after_boundary": begin
        szp_test_counterexample test = new(env, scenario);
        return test;
      end
      "mass_cancel_spread", "mass_cancel_single": begin
        szp_test_mass_cancel test = new(env, scenario == "mass_cancel_spread");
        return test;
      end
      "kill_boundary": begin
        szp_test_kill_boundary test = new(env);
        return test;
      end
      "kill_commit": begin
        szp_test_kill_commit test = new(env);
        return test;
      end
      "kill_global": begin
        szp_test_kill_global test = new(env);
        return test;
      end
      "kill_account": begin
        szp_test_kill_account test = new(env);
        return test;
      end
      "kill_release": begin
        szp_test_kill_release test = new(env);
        return test;
      end
      "kill_cancel_refused": begin
        szp_test_kill_cancel_refused test = new(env);
        return test;
      end
      "gate_cancel_refused": begin
        szp_test_gate_cancel_refused test = new(env);
        return test;
      end
      "kill_account_burst": begin
        szp_test_kill_account_burst test = new(env);
        return test;
      end
      "kill_fill_after_cancel": begin
        szp_test_kill_fill_after_cancel test = new(env);
        return test;
      end
      "kill_reset": begin
        szp_test_kill_reset test = new(env);
        return test;
      end
      "kill_disconnect": begin
        szp_test_kill_disconnect test = new(env);
        return test;
      end
      "gate_cancel_replace_race": begin
        szp_test_gate_cancel_replace_race test = new(env);
        return test;
      end
      "kill_live_venue", "kill_account_live", "random_kill_live": begin
        szp_test_kill_live test = new(env, scenario == "kill_live_venue" ? 0 :
                                      scenario == "kill_account_live" ? 1 : 2);
        return test;
      end
      "random_kill_mix": begin
        szp_test_random_kill_mix test = new(env);
        return test;
      end
      "rate_limits": begin
        szp_test_rate_limits test = new(env);
        return test;
      end
      "rate_refill_wrap": begin
        szp_test_rate_refill_wrap test = new(env);
        return test;
      end
      "rate_four_sessions": begin
        szp_test_rate_four_sessions test = new(env);
        return test;
      end
      "rate_commit": begin
        szp_test_rate_commit test = new(env);
        return test;
      end
      "counters_readback": begin
        szp_test_counters_readback test = new(env);
        return test;
      end
      "counters_clear_race": begin
        szp_test_counters_clear_race test = new(env);
        return test;
      end
      "reset_registers": begin
        szp_test_reset_registers test = new(env);
        return test;
      end
      "register_refusals": begin
        szp_test_register_refusals test = new(env);
        return test;
      end
      "register_corner_cases": begin
        szp_test_register_corner_cases test = new(env);
        return test;
      end
      "reference_stalls": begin
        szp_test_reference_stalls test = new(env);
        return test;
      end
      "reference_hold": begin
        szp_test_reference_hold test = new(env);
        return test;
      end
      "handle_same_slot": begin
        szp_test_handle_same_slot test = new(env);
        return test;
      end
      "kill_late_beat": begin
        szp_test_kill_late_beat test = new(env);
        return test;
      end
      "readback_late_beat": begin
        szp_test_readback_late_beat test = new(env);
        return test;
      end
      "slot_probe": begin
        szp_test_slot_probe test = new(env);
        return test;
      end
      "positions_churn": begin
        szp_test_positions_churn test = new(env);
        return test;
      end
      "read_ahead": begin
        szp_test_read_ahead test = new(env);
        return test;
      end
      "positions_readback_bubbles": begin
        szp_test_positions_readback_bubbles test = new(env);
        return test;
      end
      "collar_reference_present": begin
        szp_test_collar_reference_present test = new(env);
        return test;
      end
      "fill_other_side": begin
        szp_test_fill_other_side test = new(env);
        return test;
      end
      "net_notional_ends": begin
        szp_test_net_notional_ends test = new(env);
        return test;
      end
      "entry_gross_ends": begin
        szp_test_entry_gross_ends test = new(env);
        return test;
      end
      "kill_after_commits": begin
        szp_test_kill_after_commits test = new(env);
        return test;
      end
      "commands_held_records": begin
        szp_test_held_commands test = new(env);
        return test;
      end
      "entry_end_freed": begin
        szp_test_entry_end_freed test = new(env);
        return test;
      end
      "open_totals_wrap": begin
        szp_test_open_totals_wrap test = new(env);
        return test;
      end
      "readback_throughput": begin
        szp_test_readback_throughput test = new(env);
        return test;
      end
      "gross_near_end_frees": begin szp_test_gross_range test = new(env); return test; end
      "net_limit_far_toward": begin
        szp_test_net_range test = new(env, 0);
        return test;
      end
      "net_limit_far_toward_sell": begin
        szp_test_net_range test = new(env, 1);
        return test;
      end
      default: return null;
    endcase
  endfunction
endclass
