// ============================================================================
// el_host_monitor.svh : m_axis collector with random backpressure
// ============================================================================

class el_host_monitor;
  virtual el_axis_if vif;

  int              ready_percent;
  longint          cycle;
  longint          frames_received;
  longint          bytes_received;
  longint          frames_cut;
  el_frame         frames            [$];

  local el_frame   current;
  local bit        held;
  local logic [127:0] held_tdata;
  local logic [15:0]  held_tkeep;
  local logic         held_tlast;
  local logic [4:0]   held_tuser;

  function new(virtual el_axis_if bus);
    this.vif        = bus;
    ready_percent   = 70;
    cycle           = 0;
    frames_received = 0;
    bytes_received  = 0;
    frames_cut      = 0;
    held            = 0;
    current         = null;
  endfunction

  local function bit keep_valid(logic [15:0] tkeep, logic tlast);
    if (!tlast) return tkeep == 16'hFFFF;
    for (int lane = 0; lane < 16; lane++) if (tkeep[lane] == 1'b0) return (tkeep >> lane) == 0 && lane > 0;
    return 1;
  endfunction

  // A frame cut by a block reset never completes, so its first beats are discarded.
  function void cut();
    if (current != null) frames_cut++;
    current = null;
    held    = 0;
  endfunction

  // Returns the oldest collected frame, waiting for it up to a bound.
  task automatic next(output el_frame frame, input int timeout);
    int waited = 0;
    frame = null;
    while (frames.size() == 0 && waited < timeout) begin
      @(posedge vif.clk);
      waited++;
    end
    if (frames.size() > 0) frame = frames.pop_front();
  endtask

  task automatic run();
    vif.tready <= 1'b0;
    forever begin
      @(posedge vif.clk);
      cycle++;

      // handshake rules
      if (held) begin
        if (!vif.tvalid)
          el_report::error("m_axis tvalid dropped before tready");
        else if (vif.tdata !== held_tdata || vif.tkeep !== held_tkeep || vif.tlast !== held_tlast ||
                 vif.tuser !== held_tuser)
          el_report::error("m_axis payload changed while stalled");
      end
      held = vif.tvalid && !vif.tready;
      held_tdata = vif.tdata;
      held_tkeep = vif.tkeep;
      held_tlast = vif.tlast;
      held_tuser = vif.tuser;
      if (vif.tvalid === 1'bx) el_report::error("m_axis tvalid unknown");

      // beat capture
      if (vif.tvalid && vif.tready) begin
        if (!keep_valid(vif.tkeep, vif.tlast))
          el_report::error($sformatf("m_axis tkeep %h not contiguous (tlast %0d)", vif.tkeep,
                                     vif.tlast));
        if (current == null) begin
          current             = new();
          current.port        = vif.tuser[3:0];
          current.first_cycle = cycle;
        end else if (current.port != vif.tuser[3:0]) begin
          el_report::error("m_axis port changed inside a frame");
        end
        for (int lane = 0; lane < 16; lane++)
          if (vif.tkeep[lane]) current.data.push_back(vif.tdata[lane*8+:8]);
        if (vif.tlast) begin
          current.error      = vif.tuser[4];
          current.last_cycle = cycle;
          frames.push_back(current);
          frames_received++;
          bytes_received += longint'(current.length());
          current = null;
        end
      end

      vif.tready <= ($urandom_range(99) < ready_percent);
    end
  endtask
endclass
