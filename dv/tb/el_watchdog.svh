// ============================================================================
// el_watchdog.svh : cycle and progress watchdog
// ============================================================================

class el_watchdog;
  virtual el_clock_if vif;
  el_mac_driver       ingress;
  el_host_monitor     egress;

  longint limit;
  longint idle_limit;
  longint cycle;
  longint last_progress;
  longint ingress_frames;
  longint egress_frames;
  bit     expired;
  bit     fatal;
  string  reason;

  function new(virtual el_clock_if bus, longint cycle_limit, longint progress_limit);
    this.vif        = bus;
    limit           = cycle_limit;
    idle_limit      = progress_limit;
    cycle           = 0;
    last_progress   = 0;
    ingress_frames  = 0;
    egress_frames   = 0;
    expired         = 0;
    fatal           = 1;
    reason          = "";
  endfunction

  function void kick();
    last_progress = cycle;
  endfunction

  // A frame taken at ingress or completed at egress is progress. Held
  // frames can keep egress quiet for as long as ingress keeps taking frames.
  function void watch(el_mac_driver mac, el_host_monitor host);
    ingress = mac;
    egress  = host;
  endfunction

  local function void observe();
    if (ingress != null && ingress.frames_sent != ingress_frames) begin
      ingress_frames = ingress.frames_sent;
      kick();
    end
    if (egress != null && egress.frames_received != egress_frames) begin
      egress_frames = egress.frames_received;
      kick();
    end
  endfunction

  task automatic run();
    while (!expired) begin
      @(posedge vif.clk);
      cycle++;
      observe();
      if (limit > 0 && cycle >= limit) reason = $sformatf("cycle limit %0d reached", limit);
      else if (idle_limit > 0 && cycle - last_progress >= idle_limit)
        reason = $sformatf("no progress for %0d cycles", idle_limit);
      if (reason.len() > 0) begin
        expired = 1;
        if (fatal) begin
          el_report::error({"watchdog: ", reason});
          el_report::finish();
        end
      end
    end
  endtask
endclass
