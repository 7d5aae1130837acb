  // the walk ledger's view of the engine's outputs that the model has not yet explained
  class scoreboard_md_view extends walk_md_view;
    lme_scoreboard scoreboard;

    function new(lme_scoreboard scoreboard);
      this.scoreboard = scoreboard;
    endfunction

    // the record at `depth` among those seen past every record the model expects for the instrument
    virtual function ref_md peek(int instrument, int depth = 0);
      scoreboard.collect();
      if (scoreboard.md_expected.exists(instrument) && scoreboard.md_expected[instrument].size() > 0) return null;
      if (!scoreboard.md_observed.exists(instrument) || scoreboard.md_observed[instrument].size() <= depth)
        return null;
      return scoreboard.md_observed[instrument][depth];
    endfunction

    virtual function ref_report peek_report(int port, int stream, longint unsigned seq, int event_index);
      longint key;
      key = scoreboard.key_of(port, stream);
      if (!scoreboard.observed.exists(key)) return null;
      foreach (scoreboard.observed[key][i]) begin
        report_wire_t image;
        image = scoreboard.observed[key][i].image;
        if (image.seq == seq && image.event_index == event_index) return scoreboard.observed[key][i];
      end
      return null;
    endfunction
  endclass
