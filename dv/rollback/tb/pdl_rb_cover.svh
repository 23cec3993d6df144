// Cover points of the rollback unit: every epoch state against every event of the
// specification's table, and the review rows that a unit run can show

covergroup rb_epoch_cover with function sample (int state_value, int event_value);
  state: coverpoint state_value {
    bins free = {RB_EPOCH_FREE};
    bins fixed = {RB_EPOCH_FIXED};
    bins revocable = {RB_EPOCH_REVOCABLE};
    bins commit = {RB_EPOCH_COMMIT};
    bins force_drain = {RB_EPOCH_FORCE};
    bins discard = {RB_EPOCH_DISCARD};
    bins unlock = {RB_EPOCH_UNLOCK};
  }
  epoch_event: coverpoint event_value {
    bins lock = {RB_EV_LOCK};
    bins unlock = {RB_EV_UNLOCK};
    bins error_event = {RB_EV_ERROR};
    bins commit = {RB_EV_COMMIT};
    bins irrevocable = {RB_EV_IRREVOCABLE};
    bins overflow = {RB_EV_OVERFLOW};
    bins bus_error = {RB_EV_BUS_ERROR};
    bins quiet = {RB_EV_QUIET};
    bins own_error = {RB_EV_OWN_ERROR};
    bins request = {RB_EV_REQUEST};
  }
  state_event: cross state, epoch_event;
endgroup

covergroup rb_row_cover with function sample (int row_value);
  review_row: coverpoint row_value {
    bins rb1_clean_merge = {RB_ROW_1_CLEAN_MERGE};
    bins rb2_irrevocable_first = {RB_ROW_2_IRREVOCABLE_FIRST};
    bins rb2_device_read_first = {RB_ROW_2_DEVICE_READ_FIRST};
    bins rb2_status_behind_read = {RB_ROW_2_STATUS_BEHIND_READ};
    bins rb3_empty_after_commit = {RB_ROW_3_EMPTY_AFTER_COMMIT};
    bins rb5_latency = {RB_ROW_5_LATENCY};
  }
endgroup

rb_epoch_cover epoch_cover = new();
rb_row_cover row_cover = new();

function automatic void cover_sample();
  foreach (model.cover_events[i]) epoch_cover.sample(model.cover_states[i], model.cover_events[i]);
  foreach (scoreboard.rows_seen[i]) row_cover.sample(scoreboard.rows_seen[i]);
  scoreboard.rows_seen.delete();
endfunction

// The simulator gives the figures; under Verilator they come from its coverage file
function automatic void cover_report();
  $display("COVER rb_epoch_cover %0.1f", epoch_cover.get_coverage());
  $display("COVER rb_row_cover %0.1f", row_cover.get_coverage());
endfunction
