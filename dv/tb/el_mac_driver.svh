// ============================================================================
// el_mac_driver.svh : s_axis frame driver with gaps and rate control
// ============================================================================

class el_mac_driver;
  virtual el_axis_if vif;

  // pacing
  int          gap_percent;
  int          gap_maximum;
  int          stall_percent;
  int unsigned rate_numerator;
  int unsigned rate_denominator;
  int unsigned overhead;
  // cycles from one frame start to the next, at least
  int unsigned spacing;

  // statistics
  longint      cycle;
  longint      frames_sent;
  longint      bytes_sent;
  longint      beats_sent;
  longint      stall_cycles;
  longint      ready_low_cycles;
  longint      window_start;
  bit          measuring;

  el_frame     queue            [$];
  el_frame     sent             [$];
  bit          keep_sent;
  bit          busy;
  bit          in_frame;
  int          start_budget;
  longint      credit;
  longint      last_start;

  function new(virtual el_axis_if bus);
    this.vif         = bus;
    gap_percent      = 30;
    gap_maximum      = 6;
    stall_percent    = 0;
    rate_numerator   = 0;
    rate_denominator = 1;
    overhead         = 0;
    spacing          = 0;
    last_start       = 0;
    keep_sent        = 1;
    busy             = 0;
    in_frame         = 0;
    start_budget     = -1;
    credit           = 0;
    clear_statistics();
  endfunction

  function void clear_statistics();
    frames_sent      = 0;
    bytes_sent       = 0;
    beats_sent       = 0;
    stall_cycles     = 0;
    ready_low_cycles = 0;
    window_start     = cycle;
  endfunction

  // Paces frames at numerator / denominator bytes per cycle like a wire: a frame starts once the
  // previous one's time has passed, and at most one minimum frame of idle time is banked. The
  // optional overhead adds preamble and gap bytes to every frame's wire time.
  function void set_rate(int unsigned numerator, int unsigned denominator,
                         int unsigned gap_bytes = 0);
    rate_numerator   = numerator;
    rate_denominator = denominator;
    overhead         = gap_bytes;
  endfunction

  // A budget of zero stops new frames; a negative budget starts frames freely.
  function void set_start_budget(int budget);
    start_budget = budget;
  endfunction

  function void push(el_frame frame);
    queue.push_back(frame);
    busy = 1;
  endfunction

  function bit idle();
    return queue.size() == 0 && !busy;
  endfunction

  task automatic wait_idle();
    while (!idle()) @(posedge vif.clk);
  endtask

  local task automatic tick();
    @(posedge vif.clk);
    cycle++;
    if (rate_numerator != 0) begin
      credit += longint'(rate_numerator);
      if (credit > 64 * longint'(rate_denominator)) credit = 64 * longint'(rate_denominator);
    end
    if (measuring) begin
      if (!vif.tready) ready_low_cycles++;
      if (vif.tvalid && !vif.tready) stall_cycles++;
    end
  endtask

  // Every output is assigned exactly once per cycle, because the simulator may commit two
  // nonblocking assignments of one time step out of program order.
  task automatic run();
    el_frame        frame;
    int             number;
    int             gap;
    bit             presenting;
    bit             present;
    logic   [127:0] tdata;
    logic   [ 15:0] tkeep;
    frame      = null;
    number     = 0;
    gap        = 0;
    presenting = 0;
    vif.tvalid <= 1'b0;
    forever begin
      tick();

      // accepted beat
      if (presenting && vif.tready) begin
        if (number == 0) frame.first_cycle = cycle;
        beats_sent++;
        number++;
        if (number == frame.beats()) begin
          frame.last_cycle = cycle;
          frames_sent++;
          bytes_sent += longint'(frame.length());
          if (keep_sent) sent.push_back(frame);
          frame = null;
          gap   = ($urandom_range(99) < gap_percent) ? $urandom_range(gap_maximum, 1) : 0;
        end
      end

      // next beat
      present = presenting && !vif.tready;
      if (!present) begin
        if (frame == null && gap > 0) gap--;
        else if (frame == null && queue.size() > 0 && start_budget != 0 &&
                 (rate_numerator == 0 || credit >= 0) &&
                 (spacing == 0 || cycle - last_start >= longint'(spacing))) begin
          frame      = queue.pop_front();
          number     = 0;
          last_start = cycle;
          if (start_budget > 0) start_budget--;
          if (rate_numerator != 0)
            credit -= (longint'(frame.length()) + longint'(overhead)) * longint'(rate_denominator);
        end
        present = frame != null && !(number > 0 && $urandom_range(99) < stall_percent);
      end
      busy     = frame != null || queue.size() > 0;
      in_frame = frame != null;

      if (present) begin
        frame.beat(number, tdata, tkeep);
        vif.tvalid <= 1'b1;
        vif.tdata  <= tdata;
        vif.tkeep  <= tkeep;
        vif.tlast  <= (number == frame.beats() - 1);
        vif.tuser  <= {(number == frame.beats() - 1) ? frame.error : 1'b0, frame.port};
      end else begin
        // idle lanes carry random values to catch sampling without tvalid
        vif.tvalid <= 1'b0;
        vif.tdata  <= {$urandom(), $urandom(), $urandom(), $urandom()};
        vif.tkeep  <= 16'($urandom());
        vif.tlast  <= 1'($urandom());
        vif.tuser  <= 5'($urandom());
      end
      presenting = present;
    end
  endtask
endclass
