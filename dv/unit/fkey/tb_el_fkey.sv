// ============================================================================
// tb_el_fkey.sv : el_fkey unit test
// ============================================================================

`include "el_defs.vh"

module tb_el_fkey;

  localparam int CYCLE_LIMIT = 200000;
  localparam int SIZES = 3;
  localparam int SIZE_LOG2[SIZES] = '{16, 20, 24};

  // ==========================================================================
  // Clock, reset and DUTs
  // ==========================================================================
  logic clk;
  // Checkers sample the asynchronous reset in disable iff
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  logic                     prs_valid;
  logic [EL_PRS_DESC_W-1:0] prs_desc;
  logic                     fc_ready;
  logic [    EL_SEED_W-1:0] cfg_hash_seed;
  logic                     prs_ready     [SIZES];
  logic                     fc_valid      [SIZES];
  logic [     EL_PKT_W-1:0] fc_pkt        [SIZES];
  logic [     EL_KEY_W-1:0] fc_key        [SIZES];
  logic [  EL_BUCKET_W-1:0] fc_bucket1    [SIZES];
  logic [  EL_BUCKET_W-1:0] fc_bucket2    [SIZES];
  logic [      EL_FP_W-1:0] fc_fp         [SIZES];
  logic                     idle          [SIZES];

  for (genvar size = 0; size < SIZES; size++) begin : g_dut
    el_fkey #(
        .FLOWS_LOG2(SIZE_LOG2[size])
    ) u_dut (
        .clk          (clk),
        .rst_n        (rst_n),
        .prs_valid    (prs_valid),
        .prs_ready    (prs_ready[size]),
        .prs_desc     (prs_desc),
        .fc_valid     (fc_valid[size]),
        .fc_ready     (fc_ready),
        .fc_pkt       (fc_pkt[size]),
        .fc_key       (fc_key[size]),
        .fc_bucket1   (fc_bucket1[size]),
        .fc_bucket2   (fc_bucket2[size]),
        .fc_fp        (fc_fp[size]),
        .cfg_hash_seed(cfg_hash_seed),
        .idle         (idle[size])
    );
  end

  // ==========================================================================
  // Reference hash (flow key section of the unit documents)
  // ==========================================================================
  localparam logic [31:0] NODE[8] = '{
      32'h6A09E667,
      32'hBB67AE85,
      32'h3C6EF372,
      32'hA54FF53A,
      32'h510E527F,
      32'h9B05688C,
      32'h1F83D9AB,
      32'h5BE0CD19
  };
  localparam logic [31:0] LANE[3] = '{32'h00000000, 32'h71374491, 32'hB5C0FBCF};

  function automatic logic [31:0] rotl(logic [31:0] value, int amount);
    return (value << amount) | (value >> (32 - amount));
  endfunction

  function automatic logic [31:0] mix(logic [31:0] left, logic [31:0] right, logic [31:0] key);
    return rotl((left ^ key) + right, 11) ^ rotl(right, 19);
  endfunction

  function automatic logic [31:0] lane_hash(logic [EL_KEY_W-1:0] key, logic [31:0] seed,
                                            logic [1:0] lane);
    logic [319:0] padded;
    logic [ 31:0] word      [10];
    logic [ 31:0] level1    [ 5];
    logic [ 31:0] level2    [ 3];
    logic [ 31:0] level3    [ 2];
    logic [ 31:0] value;
    logic [ 31:0] lane_seed;
    padded = 320'(key);
    for (int index = 0; index < 10; index++) word[index] = padded[index*32+:32];
    lane_seed = seed ^ LANE[lane];
    for (int index = 0; index < 5; index++) begin
      level1[index] = mix(word[2*index], word[2*index+1], lane_seed ^ NODE[index]);
    end
    level2[0] = mix(level1[0], level1[1], lane_seed ^ NODE[5]);
    level2[1] = mix(level1[2], level1[3], lane_seed ^ NODE[6]);
    level2[2] = level1[4];
    level3[0] = mix(level2[0], level2[1], lane_seed ^ NODE[7]);
    level3[1] = level2[2];
    value = mix(level3[0], level3[1], lane_seed);
    value = (value ^ rotl(value, 7)) + (rotl(value, 22) ^ lane_seed);
    value = (value ^ rotl(value, 13)) + (rotl(value, 26) ^ ~lane_seed);
    return value;
  endfunction

  typedef struct {
    logic [EL_PKT_W-1:0]    pkt;
    logic [EL_KEY_W-1:0]    key;
    logic [EL_BUCKET_W-1:0] bucket1[SIZES];
    logic [EL_BUCKET_W-1:0] bucket2[SIZES];
    logic [EL_FP_W-1:0]     fp;
  } expect_t;

  function automatic expect_t model(logic [EL_PRS_DESC_W-1:0] desc, logic [63:0] seed);
    expect_t result;
    logic [127:0] saddr = desc[EL_PRS_SADDR_LSB+:128];
    logic [127:0] daddr = desc[EL_PRS_DADDR_LSB+:128];
    logic [15:0] sport = desc[EL_PRS_SPORT_LSB+:16];
    logic [15:0] dport = desc[EL_PRS_DPORT_LSB+:16];
    logic src_hi = (saddr > daddr) || (saddr == daddr && sport > dport);
    logic [EL_BUCKET_W-1:0] bucket_hash;
    logic [EL_BUCKET_W-1:0] fold;
    logic [EL_BUCKET_W-1:0] mask;
    logic [EL_BUCKET_W-1:0] step;
    result.key = '0;
    result.key[EL_KEY_PORT_HI_LSB+:16] = src_hi ? sport : dport;
    result.key[EL_KEY_PORT_LO_LSB+:16] = src_hi ? dport : sport;
    result.key[EL_KEY_ADDR_HI_LSB+:128] = src_hi ? saddr : daddr;
    result.key[EL_KEY_ADDR_LO_LSB+:128] = src_hi ? daddr : saddr;
    result.key[EL_KEY_PROTO_LSB+:8] = desc[EL_PRS_UDP_LSB] ? 8'd17 : 8'd6;
    result.key[EL_KEY_V6_LSB] = desc[EL_PRS_V6_LSB];
    result.pkt = '0;
    result.pkt[EL_PKT_ID_LSB+:EL_PKT_ID_W] = desc[EL_PRS_PKT_ID_LSB+:EL_PKT_ID_W];
    result.pkt[EL_PKT_LEN_LSB+:EL_LEN_W] = desc[EL_PRS_LEN_LSB+:EL_LEN_W];
    result.pkt[EL_PKT_PORT_LSB+:EL_PORT_W] = desc[EL_PRS_PORT_LSB+:EL_PORT_W];
    result.pkt[EL_PKT_UDP_LSB] = desc[EL_PRS_UDP_LSB];
    result.pkt[EL_PKT_DIR_LSB] = src_hi;
    result.pkt[EL_PKT_POFF_LSB+:EL_OFF_W] = desc[EL_PRS_POFF_LSB+:EL_OFF_W];
    result.pkt[EL_PKT_PLEN_LSB+:EL_LEN_W] = desc[EL_PRS_PLEN_LSB+:EL_LEN_W];
    result.pkt[EL_PKT_SEQ_LSB+:32] = desc[EL_PRS_SEQ_LSB+:32];
    result.pkt[EL_PKT_ACK_LSB+:32] = desc[EL_PRS_ACK_LSB+:32];
    result.pkt[EL_PKT_FLAGS_LSB+:8] = desc[EL_PRS_FLAGS_LSB+:8];
    result.pkt[EL_PKT_PTYPE_LSB+:EL_PTYPE_W] = EL_PTYPE_PKT;
    bucket_hash = lane_hash(result.key, seed[31:0], 0) [EL_BUCKET_W-1:0];
    result.fp = {
      lane_hash(result.key, seed[63:32], 2) [15:0], lane_hash(result.key, seed[63:32], 1)
    };
    fold = result.fp[EL_BUCKET_W-1:0] ^ result.fp[24+:EL_BUCKET_W];
    for (int size = 0; size < SIZES; size++) begin
      mask = EL_BUCKET_W'((1 << (SIZE_LOG2[size] - 1)) - 1);
      result.bucket1[size] = bucket_hash & mask;
      step = fold & mask;
      if (step == '0) step = 1;
      result.bucket2[size] = result.bucket1[size] ^ step;
    end
    return result;
  endfunction

  // ==========================================================================
  // Stimulus and scoreboard
  // ==========================================================================
  int      cycle;
  int      errors;
  int      valid_percent;
  int      ready_percent;
  int      sent;
  int      checked;
  expect_t expected      [$];
  expect_t pair_first    [$];

  task automatic fail(string text);
    errors++;
    $display("[%0d] ERROR %s", cycle, text);
    if (errors > 20) begin
      $display("FAIL tb_el_fkey: too many errors");
      $finish;
    end
  endtask

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > CYCLE_LIMIT) begin
        $display("FAIL tb_el_fkey: cycle watchdog");
        $finish;
      end
    end
  end

  function automatic logic [EL_PRS_DESC_W-1:0] random_desc(int style);
    logic [EL_PRS_DESC_W-1:0] desc;
    logic v6;
    desc = '0;
    for (int chunk = 0; chunk < (EL_PRS_DESC_W + 31) / 32; chunk++) begin
      desc[chunk*32+:32] = $urandom;
    end
    v6 = 1'($urandom_range(1));
    if (!v6) begin
      desc[EL_PRS_SADDR_LSB+32+:96] = '0;
      desc[EL_PRS_DADDR_LSB+32+:96] = '0;
    end
    desc[EL_PRS_V6_LSB] = v6;
    case (style)
      1: desc[EL_PRS_DADDR_LSB+:128] = desc[EL_PRS_SADDR_LSB+:128];
      2: begin
        desc[EL_PRS_DADDR_LSB+:128] = desc[EL_PRS_SADDR_LSB+:128];
        desc[EL_PRS_DPORT_LSB+:16]  = desc[EL_PRS_SPORT_LSB+:16];
      end
      3: desc[EL_PRS_DADDR_LSB+:128] = desc[EL_PRS_SADDR_LSB+:128] ^ 128'd1;
      default: ;
    endcase
    return desc;
  endfunction

  function automatic logic [EL_PRS_DESC_W-1:0] reverse(logic [EL_PRS_DESC_W-1:0] desc);
    logic [EL_PRS_DESC_W-1:0] other = desc;
    other[EL_PRS_SADDR_LSB+:128] = desc[EL_PRS_DADDR_LSB+:128];
    other[EL_PRS_DADDR_LSB+:128] = desc[EL_PRS_SADDR_LSB+:128];
    other[EL_PRS_SPORT_LSB+:16] = desc[EL_PRS_DPORT_LSB+:16];
    other[EL_PRS_DPORT_LSB+:16] = desc[EL_PRS_SPORT_LSB+:16];
    other[EL_PRS_SEQ_LSB+:32] = $urandom;
    return other;
  endfunction

  task automatic send(logic [EL_PRS_DESC_W-1:0] desc);
    while ($urandom_range(
        99
    ) >= valid_percent) begin
      @(negedge clk);
      prs_valid = 1'b0;
    end
    @(negedge clk);
    prs_valid = 1'b1;
    prs_desc  = desc;
    expected.push_back(model(desc, cfg_hash_seed));
    sent++;
    // prs_ready follows fc_ready, which the sink sets at this same edge
    #0.25;
    while (!prs_ready[0]) begin
      @(negedge clk);
      #0.25;
    end
  endtask

  // Output check at the falling edge, ready decided there for the next rise
  int pair_index;

  initial begin
    expect_t want;
    expect_t first;
    logic same_ends;
    fc_ready   = 1'b0;
    pair_index = 0;
    forever begin
      @(negedge clk);
      fc_ready = ($urandom_range(99) < ready_percent);
      for (int size = 1; size < SIZES; size++) begin
        if (fc_valid[size] !== fc_valid[0] || prs_ready[size] !== prs_ready[0]) begin
          fail("table sizes out of step");
        end
      end
      if (rst_n && fc_valid[0] && fc_ready) begin
        if (expected.size() == 0) begin
          fail("unexpected record");
        end else begin
          want = expected.pop_front();
          checked++;
          if (fc_pkt[0] !== want.pkt) fail($sformatf("record %0d pkt", checked));
          if (fc_key[0] !== want.key) fail($sformatf("record %0d key", checked));
          if (fc_fp[0] !== want.fp) fail($sformatf("record %0d fingerprint", checked));
          for (int size = 0; size < SIZES; size++) begin
            if (fc_bucket1[size] !== want.bucket1[size] || fc_bucket2[size] !== want.bucket2[size]) begin
              fail($sformatf(
                   "record %0d buckets at log2 %0d: %h/%h want %h/%h",
                   checked,
                   SIZE_LOG2[size],
                   fc_bucket1[size],
                   fc_bucket2[size],
                   want.bucket1[size],
                   want.bucket2[size]
                   ));
            end
            if (fc_key[size] !== fc_key[0] || fc_fp[size] !== fc_fp[0]) fail("sizes disagree");
          end
          // Both directions of a flow: same key and buckets, opposite direction
          if (pair_index % 2 == 0) begin
            pair_first.push_back(want);
          end else begin
            first = pair_first.pop_front();
            same_ends = (fc_key[0][EL_KEY_PORT_HI_LSB+:16] == fc_key[0][EL_KEY_PORT_LO_LSB+:16]) &&
                (fc_key[0][EL_KEY_ADDR_HI_LSB+:128] == fc_key[0][EL_KEY_ADDR_LO_LSB+:128]);
            if (fc_key[0] !== first.key || fc_fp[0] !== first.fp ||
                fc_bucket1[0] !== first.bucket1[0] || fc_bucket2[0] !== first.bucket2[0]) begin
              fail($sformatf("record %0d: reverse direction gives another key or bucket", checked));
            end
            if (!same_ends && fc_pkt[0][EL_PKT_DIR_LSB] == first.pkt[EL_PKT_DIR_LSB]) begin
              fail($sformatf("record %0d: both directions have the same dir bit", checked));
            end
          end
          pair_index++;
        end
      end
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    logic [EL_PRS_DESC_W-1:0] desc;
    int buckets_hit[1024];
    int used;

    errors = 0;
    sent = 0;
    checked = 0;
    valid_percent = 100;
    ready_percent = 100;
    prs_valid = 1'b0;
    prs_desc = '0;
    cfg_hash_seed = {32'h7F4A7C15, 32'h9E3779B9};
    rst_n = 1'b1;
    #0.25;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (int phase = 0; phase < 4; phase++) begin
      valid_percent = (phase == 0) ? 100 : 40 + 20 * phase;
      ready_percent = (phase == 0) ? 100 : 30 + 20 * phase;
      if (phase == 2) cfg_hash_seed = {$urandom, $urandom};
      if (phase == 3) cfg_hash_seed = {32'h0BADF00D, 32'h0BADF00D};
      for (int flow = 0; flow < 1000; flow ++) begin
        desc = random_desc((flow % 7 < 4) ? 0 : flow % 7 - 3);
        send(desc);
        send(reverse(desc));
      end
      @(negedge clk);
      prs_valid = 1'b0;
      while (expected.size() != 0 || !idle[0]) @(negedge clk);
      $display("[%0d] phase %0d: %0d records checked", cycle, phase, checked);
    end

    // Bucket spread of consecutive addresses at 2^11 buckets of 2^10 shown
    foreach (buckets_hit[index]) buckets_hit[index] = 0;
    used = 0;
    for (int flow = 0; flow < 4096; flow ++) begin
      expect_t item;
      desc = '0;
      desc[EL_PRS_SADDR_LSB+:32] = 32'h0A000000 + flow;
      desc[EL_PRS_DADDR_LSB+:32] = 32'hC0A80001;
      desc[EL_PRS_SPORT_LSB+:16] = 16'd1024;
      desc[EL_PRS_DPORT_LSB+:16] = 16'd80;
      item = model(desc, cfg_hash_seed);
      buckets_hit[item.bucket1[0][9:0]]++;
    end
    foreach (buckets_hit[index]) if (buckets_hit[index] != 0) used++;
    $display("reference hash: 4096 consecutive flows use %0d of 1024 buckets", used);
    if (used < 950) fail("reference bucket hash spreads consecutive flows poorly");

    if (errors == 0 && checked == sent) $display("PASS tb_el_fkey");
    else $display("FAIL tb_el_fkey: %0d errors, %0d of %0d records", errors, checked, sent);
    $finish;
  end

endmodule
