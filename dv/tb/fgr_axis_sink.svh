class fgr_axis_beat;
  logic [63:0] data;
  logic        user;
  logic        last;
  longint      cycle;
endclass

class fgr_axis_sink;
  virtual fgr_axis_if vif;
  fgr_rng             rng;
  mailbox #(fgr_axis_beat) beats;
  real                ready_prob = 1.0;
  int                 hold_low   = 0;    // clocks of TREADY forced low, counted down
  int                 errors;
  longint             cycle;
  longint             count;
  longint             stall_max;         // longest TVALID wait seen
  bit                 in_reset;          // set by the environment around a reset
  bit                 toggle;            // TREADY alternates every clock, also in reset
  bit                 toggle_level;

  function new(virtual fgr_axis_if vif_in, fgr_rng rng_in);
    vif    = vif_in;
    rng    = rng_in;
    beats  = new();
    errors = 0;
    cycle  = 0;
    count  = 0;
    in_reset = 0;
    toggle   = 0;
    toggle_level = 0;
    stall_max  = 0;
  endfunction

  function void fail(string why);
    $display("RESULT FAIL axis: %s at clock %0d", why, cycle);
    errors++;
  endfunction

  // Runs for ever, sampling at each rising edge.
  task run();
    logic        held_valid;
    logic [63:0] held_data;
    logic        held_user;
    logic        held_last;
    longint      stall;
    held_valid = 0;
    stall      = 0;
    vif.tready <= 1'b0;
    forever begin
      bit ready;
      @(posedge vif.clk);
      cycle++;

      toggle_level = !toggle_level;
      if (in_reset) begin
        held_valid = 0;
        vif.tready <= toggle ? toggle_level : 1'b0;
        continue;
      end

      // PROTOCOL
      if ($isunknown(vif.tvalid)) fail("TVALID is X");
      if (vif.tvalid === 1'b1 && $isunknown({vif.tdata, vif.tuser, vif.tlast}))
        fail("TDATA, TUSER or TLAST is X while TVALID");
      if (held_valid) begin
        if (vif.tvalid !== 1'b1) fail("TVALID dropped before TREADY");
        else if (vif.tdata !== held_data || vif.tuser !== held_user || vif.tlast !== held_last)
          fail("payload changed while stalled");
      end

      // HANDSHAKE
      if (vif.tvalid === 1'b1 && vif.tready === 1'b1) begin
        fgr_axis_beat beat;
        beat       = new();
        beat.data  = vif.tdata;
        beat.user  = vif.tuser;
        beat.last  = vif.tlast;
        beat.cycle = cycle;
        beats.put(beat);
        count++;
        held_valid = 0;
        stall      = 0;
      end else if (vif.tvalid === 1'b1) begin
        held_valid = 1;
        held_data  = vif.tdata;
        held_user  = vif.tuser;
        held_last  = vif.tlast;
        stall++;
        if (stall > stall_max) stall_max = stall;
      end else begin
        held_valid = 0;
      end

      // NEXT TREADY
      if (hold_low > 0) begin
        hold_low--;
        ready = 0;
      end else if (toggle) begin
        ready = toggle_level;
      end else begin
        ready = (ready_prob >= 1.0) ? 1'b1 : rng.chance(ready_prob);
      end
      vif.tready <= ready;
    end
  endtask
endclass
