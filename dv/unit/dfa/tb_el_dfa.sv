// ============================================================================
// tb_el_dfa.sv : dFA engine testbench against the uncompressed DFA
// ============================================================================

`include "el_defs.vh"
`include "el_img_defs.vh"
`include "el_dfa_defs.vh"

module tb_el_dfa;
  import el_dfa_tb_pkg::*;

  localparam int ENGINES = EL_ENGINES;
  localparam int CELLS = EL_CELLS;

  // ==========================================================================
  // Clock, reset and ports
  // ==========================================================================
  logic clk;
  // Checkers sample the asynchronous reset in disable iff
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  always #1 clk = ~clk;

  // Model state lives in class objects updated in place at the clock edge,
  // and integer indices carry more bits than the fields they name
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off UNUSEDSIGNAL */

  logic [         ENGINES-1:0] job_valid;
  wire  [         ENGINES-1:0] job_ready;
  logic [ENGINES*EL_JOB_W-1:0] job;
  wire                         end_valid;
  logic                        end_ready;
  wire  [        EL_END_W-1:0] end_rec;
  wire                         match_valid;
  logic                        match_ready;
  wire  [      EL_MATCH_W-1:0] match;
  wire                         pbuf_rd_valid;
  logic                        pbuf_rd_ready;
  wire  [       EL_CELL_W-1:0] pbuf_rd_cell;
  wire                         pbuf_rd_word;
  wire  [    EL_PRD_TAG_W-1:0] pbuf_rd_tag;
  logic                        pbuf_rsp_valid;
  logic [       EL_WORD_W-1:0] pbuf_rsp_data;
  logic [       EL_CELL_W-1:0] pbuf_rsp_next;
  logic [    EL_PRD_TAG_W-1:0] pbuf_rsp_tag;
  logic                        rld_valid;
  wire                         rld_ready;
  logic                        rld_target;
  logic [        EL_GEN_W-1:0] rld_gen;
  logic [    EL_DFA_IDX_W-1:0] rld_dfa;
  logic [  EL_RULE_ADDR_W-1:0] rld_addr;
  logic [       EL_WORD_W-1:0] rld_data;
  wire  [                 4:0] cnt_bytes;
  wire                         idle;

  el_dfa u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_valid     (job_valid),
      .job_ready     (job_ready),
      .job           (job),
      .end_valid     (end_valid),
      .end_ready     (end_ready),
      .end_rec       (end_rec),
      .match_valid   (match_valid),
      .match_ready   (match_ready),
      .match         (match),
      .pbuf_rd_valid (pbuf_rd_valid),
      .pbuf_rd_ready (pbuf_rd_ready),
      .pbuf_rd_cell  (pbuf_rd_cell),
      .pbuf_rd_word  (pbuf_rd_word),
      .pbuf_rd_tag   (pbuf_rd_tag),
      .pbuf_rsp_valid(pbuf_rsp_valid),
      .pbuf_rsp_data (pbuf_rsp_data),
      .pbuf_rsp_next (pbuf_rsp_next),
      .pbuf_rsp_tag  (pbuf_rsp_tag),
      .rld_valid     (rld_valid),
      .rld_ready     (rld_ready),
      .rld_target    (rld_target),
      .rld_gen       (rld_gen),
      .rld_dfa       (rld_dfa),
      .rld_addr      (rld_addr),
      .rld_data      (rld_data),
      .cnt_bytes     (cnt_bytes),
      .idle          (idle)
  );

  // ==========================================================================
  // Test configuration
  // ==========================================================================
  string           mode;
  string           payload_kind;
  string           image_dir        [    2];
  int              seed;
  int              max_cycles;
  int              flows_per_engine;
  int              engines_used;
  int              packets_per_flow;
  int              dfas_per_flow;
  int              ready_percent;
  int              pbuf_latency;
  int              resume_percent;
  int              epoch_percent;
  int              gen1_percent;
  int              measure_start;
  int              measure_cycles;
  int              length_limit;
  real             target_rate;
  bit              gen_loaded       [    2];
  int              gen_dfas         [    2];
  dfa_ref          refs             [    2] [ 4];
  logic    [255:0] rule_mem         [    2] [int];
  int              errors;
  longint          cycle;

  // ==========================================================================
  // Packet buffer model
  // ==========================================================================
  logic    [  7:0] cell_bytes       [CELLS] [64];
  int              cell_next        [CELLS];
  int              cell_owner       [CELLS];
  int              free_cells       [    $];
  packet_t         packets          [int];

  typedef struct {
    int     cell_id;
    int     word;
    int     tag;
    longint due;
  } pbuf_read_t;
  pbuf_read_t               pbuf_reads     [      $];

  // ==========================================================================
  // Streams and jobs
  // ==========================================================================
  flow_t                    flows          [      $];
  stream_t                  streams        [int];
  job_t                     job_queue      [ENGINES] [$];
  int                       jobs_ended;
  int                       jobs_made;
  int                       matches_seen;
  int                       leaves_seen;
  int                       resumes_given;
  bit         [ENGINES-1:0] presenting;
  longint                   bytes_measured;
  longint                   bytes_total;

  function automatic int stream_key(int flow, int dir, int dfa);
    return (dfa << 12) | (dir << 11) | flow;
  endfunction

  function automatic void fail(string message);
    errors++;
    $display("ERROR @%0d: %s", cycle, message);
    if (errors > 20) begin
      $display("FAIL: too many errors");
      $fatal(1);
    end
  endfunction

  // ==========================================================================
  // Images
  // ==========================================================================
  task automatic load_image(int gen);
    logic [255:0] words[$];
    int dfas;
    int actions;
    int base;
    int count;
    read_words({image_dir[gen], "/image.hex"}, words);
    dfas    = int'(words[0][EL_IMG_GEN_DFAS_LSB+:EL_IMG_GEN_DFAS_W]);
    base    = int'(words[0][EL_IMG_GEN_BASE_LSB+:EL_IMG_GEN_BASE_W]);
    count   = int'(words[0][EL_IMG_GEN_WORDS_LSB+:EL_IMG_GEN_WORDS_W]);
    actions = int'(words[0][EL_IMG_GEN_ACTIONS_LSB+:EL_IMG_GEN_ACTIONS_W]);
    if (words[0][31:0] != EL_IMG_MAGIC) begin
      fail($sformatf("image %s has a bad magic", image_dir[gen]));
    end
    gen_dfas[gen] = dfas;
    for (int number = 0; number < dfas; number++) begin
      refs[gen][number] = new();
      refs[gen][number].load(image_dir[gen], number);
    end
    for (int word = 0; word < count; word++) begin
      rule_mem[gen][base+word] = words[1+dfas+actions+word];
    end
    for (int number = 0; number < dfas; number++) begin
      for (int state = 0; state < refs[gen][number].states(); state++) begin
        refs[gen][number].ident_state[int'(rule_mem[gen][refs[gen][number].entry[state]][
            EL_IMG_ENT_RESUME_PTR_LSB+:EL_IMG_ENT_RESUME_PTR_W])] = state;
      end
    end

    // DFA headers, then the rule words, in the order of the image
    for (int header = 0; header < dfas; header++) begin
      rld_put(1'b1, gen, header, 0, words[1+header]);
    end
    for (int word = 0; word < count; word++) begin
      rld_put(1'b0, gen, 0, base + word, words[1+dfas+actions+word]);
    end
    while (rld_queue.size() != 0) @(negedge clk);
    gen_loaded[gen] = 1'b1;
    $display("image gen %0d: %0d DFAs, %0d words from %0d", gen, dfas, count, base);
  endtask

  typedef struct {
    bit           target;
    int           gen;
    int           dfa;
    int           addr;
    logic [255:0] data;
  } rld_item_t;
  rld_item_t rld_queue [$];
  bit        rld_taken;

  function automatic void rld_put(bit target, int gen, int dfa, int addr, logic [255:0] data);
    rld_item_t item;
    item.target = target;
    item.gen    = gen;
    item.dfa    = dfa;
    item.addr   = addr;
    item.data   = data;
    rld_queue.push_back(item);
  endfunction

  always @(posedge clk) begin
    rld_taken <= rld_valid && rld_ready;
  end

  always @(negedge clk) begin
    if (rld_taken) begin
      void'(rld_queue.pop_front());
      rld_valid <= 1'b0;
    end
    if ((!rld_valid || rld_taken) && rld_queue.size() != 0 && $urandom_range(99) < 80) begin
      rld_item_t item;
      item = rld_queue[0];
      rld_valid  <= 1'b1;
      rld_target <= item.target;
      rld_gen    <= EL_GEN_W'(item.gen);
      rld_dfa    <= EL_DFA_IDX_W'(item.dfa);
      rld_addr   <= EL_RULE_ADDR_W'(item.addr);
      rld_data   <= item.data;
    end
  end

  // Saved state of the DUT named by the state's identity
  function automatic int state_of(int gen, int dfa, int addr);
    int ident;
    if (!rule_mem[gen].exists(addr)) begin
      return -1;
    end
    ident = int'(rule_mem[gen][addr][EL_IMG_ENT_RESUME_PTR_LSB+:EL_IMG_ENT_RESUME_PTR_W]);
    if (!refs[gen][dfa].ident_state.exists(ident)) begin
      return -1;
    end
    return refs[gen][dfa].ident_state[ident];
  endfunction

  // ==========================================================================
  // Payload
  // ==========================================================================
  string vocabulary[$] = '{
      "GET / HTTP/1.1\r\n",
      "hello world",
      "abc",
      "a12345z",
      "evil12cmd",
      "evil1234cmd",
      "foobaz",
      "barbaz",
      "Zxxx",
      "admin:",
      "administrator:",
      "NullPointerException",
      "run.exe\000",
      "lib.dll\000",
      "555-1234",
      "the ",
      "quick ",
      "brown ",
      "fox ",
      "jumps ",
      "over ",
      "lazy ",
      "dog ",
      "\r\n",
      "Host: example\r\n",
      "abcabc",
      "aaaa",
      "hello ",
      "x",
      "0",
      "9",
      "cmd",
      "evil",
      "zz"
  };

  // Matching strings of the rules of generation 0, one word each
  logic [255:0] samples[$];

  function automatic void fill_payload(ref byte payload[$], input int length);
    string word;
    logic [255:0] sample;
    payload.delete();
    if (payload_kind == "zeros") begin
      repeat (length) payload.push_back(8'h00);
    end else if ((payload_kind == "random") || ((payload_kind == "mixed") && ($urandom_range(
            1
        ) == 0))) begin
      repeat (length) payload.push_back(byte'($urandom_range(255)));
    end else begin
      while (payload.size() < length) begin
        if ($urandom_range(9) == 0) begin
          payload.push_back(byte'($urandom_range(255)));
        end else if ($urandom_range(15) == 0) begin
          repeat (4) payload.push_back(8'h90);
        end else if ((samples.size() != 0) && ($urandom_range(3) == 0)) begin
          sample = samples[$urandom_range(samples.size()-1)];
          for (int index = 1; index <= int'(sample[7:0]); index++) begin
            payload.push_back(byte'(sample[8*index+:8]));
          end
        end else begin
          word = vocabulary[$urandom_range(vocabulary.size()-1)];
          for (int index = 0; index < word.len(); index++) begin
            payload.push_back(byte'(word[index]));
          end
        end
      end
      while (payload.size() > length) void'(payload.pop_back());
    end
  endfunction

  // ==========================================================================
  // Job generation (the dispatcher's part)
  // ==========================================================================
  function automatic bit make_packet(flow_t flow);
    byte     payload      [$];
    int      length;
    int      offset;
    int      frame;
    int      cells_needed;
    int      head;
    packet_t packet;

    if (mode == "perf") begin
      // sized so that every engine's running and waiting jobs fit the buffer
      length = 700;
    end else begin
      case ($urandom_range(
          9
      ))
        0: length = $urandom_range(8);
        1, 2, 3: length = $urandom_range(1, 64);
        4, 5: length = $urandom_range(65, 400);
        default: length = $urandom_range(400, 1460);
      endcase
      if (length > length_limit) length = $urandom_range(length_limit);
    end
    offset = (mode == "perf") ? 54 : $urandom_range(300);
    frame  = offset + length + $urandom_range(16);
    if (frame > EL_MAX_FRAME) frame = EL_MAX_FRAME;
    if (offset + length > frame) length = frame - offset;
    cells_needed = (frame + 63) / 64;
    if (free_cells.size() < cells_needed) begin
      return 1'b0;
    end

    // cells in random order
    packet = new();
    for (int index = 0; index < cells_needed; index++) begin
      int pick;
      pick = $urandom_range(free_cells.size() - 1);
      packet.cells.push_back(free_cells[pick]);
      free_cells.delete(pick);
    end
    head = packet.cells[0];
    fill_payload(payload, length);
    for (int index = 0; index < cells_needed; index++) begin
      int cell_id;
      cell_id = packet.cells[index];
      cell_owner[cell_id] = head;
      cell_next[cell_id] = (index + 1 < cells_needed) ? packet.cells[index+1] :
          $urandom_range(CELLS - 1);
      for (int lane = 0; lane < 64; lane++) begin
        int position;
        position = index * 64 + lane;
        if (position >= offset && position < offset + length) begin
          cell_bytes[cell_id][lane] = payload[position-offset];
        end else begin
          cell_bytes[cell_id][lane] = byte'($urandom_range(255));
        end
      end
    end
    packet.jobs_left = flow.streams.size();
    packets[head] = packet;

    // one job per active DFA, expected results from the reference scan
    if (flow.restart_next == 1'b0 && $urandom_range(99) < epoch_percent) begin
      flow.epoch = (flow.epoch + 1) % 256;
      flow.soff = $urandom;
      flow.restart_next = 1'b1;
    end
    foreach (flow.streams[number]) begin
      stream_t stream;
      job_t    item;
      int      state;
      stream = flow.streams[number];
      stream.epoch = flow.epoch;
      item = new();
      item.stream = stream;
      item.id = jobs_made++;
      item.pkt = head;
      item.off = offset;
      item.len = length;
      item.soff = flow.soff;
      item.restart = flow.restart_next;
      item.epoch = flow.epoch;
      item.tag = $urandom_range(255);
      state = item.restart ? 0 : stream.ref_state;
      for (int index = 0; index < length; index++) begin
        state = refs[stream.gen][stream.dfa].step(state, int'(payload[index]) & 255);
        for (int entry = 0; entry < refs[stream.gen][stream.dfa].match_count(state); entry++) begin
          exp_match_t expected;
          expected.rule = refs[stream.gen][stream.dfa].match_rule[
              refs[stream.gen][stream.dfa].match_offset(state)+entry];
          expected.soff = flow.soff + index;
          expected.pkt = head;
          expected.job = item.id;
          stream.exp_matches.push_back(expected);
        end
      end
      stream.ref_state = state;
      begin
        exp_end_t expected_end;
        expected_end.tag   = item.tag;
        expected_end.pkt   = head;
        expected_end.state = state;
        expected_end.epoch = flow.epoch;
        expected_end.job   = item.id;
        stream.exp_ends.push_back(expected_end);
      end
      job_queue[flow.engine].push_back(item);
    end
    flow.restart_next = 1'b0;
    flow.soff = flow.soff + length;
    flow.packets_left--;
    return 1'b1;
  endfunction

  function automatic void make_flows();
    int next_flow;
    next_flow = 1;
    for (int engine = 0; engine < engines_used; engine++) begin
      for (int index = 0; index < flows_per_engine; index++) begin
        flow_t flow;
        int gen;
        flow = new();
        flow.flow = next_flow;
        next_flow += 1 + $urandom_range(3);
        flow.dir = $urandom_range(1);
        gen = (gen_loaded[1] && $urandom_range(99) < gen1_percent) ? 1 : 0;
        flow.gen = gen;
        flow.epoch = $urandom_range(255);
        flow.engine = engine;
        flow.soff = (mode == "perf") ? 0 : $urandom;
        flow.packets_left = packets_per_flow;
        flow.restart_next = 1'b1;
        for (int number = 0; number < gen_dfas[gen] && number < dfas_per_flow; number++) begin
          stream_t stream;
          int dfa;
          dfa = (dfas_per_flow == 1) ? (index % gen_dfas[gen]) : number;
          stream = new();
          stream.flow = flow.flow;
          stream.dir = flow.dir;
          stream.dfa = dfa;
          stream.gen = gen;
          stream.epoch = flow.epoch;
          stream.engine = engine;
          stream.ref_state = 0;
          stream.ctx_valid = 1'b0;

          // a stream that starts from a state saved in its flow context
          if ($urandom_range(99) < resume_percent) begin
            int state;
            state = $urandom_range(refs[gen][dfa].states() - 1);
            stream.ref_state = state;
            stream.ctx_valid = 1'b1;
            stream.ctx_addr = refs[gen][dfa].entry[state];
            stream.ctx_gen = gen;
            stream.ctx_epoch = flow.epoch;
            flow.restart_next = 1'b0;
            resumes_given++;
          end
          streams[stream_key(stream.flow, stream.dir, stream.dfa)] = stream;
          flow.streams.push_back(stream);
        end
        flows.push_back(flow);
      end
    end
  endfunction

  // Keep every engine's queue topped up
  int generate_cursor[ENGINES];
  function automatic void generate_jobs();
    for (int engine = 0; engine < engines_used; engine++) begin
      if (job_queue[engine].size() < ((mode == "perf") ? 1 : 8)) begin
        for (int step = 0; step < flows_per_engine; step++) begin
          int index;
          flow_t flow;
          index = engine * flows_per_engine + (generate_cursor[engine] + step) % flows_per_engine;
          flow  = flows[index];
          if (flow.packets_left > 0) begin
            if (make_packet(flow)) begin
              generate_cursor[engine] = (generate_cursor[engine] + step + 1) % flows_per_engine;
            end
            break;
          end
        end
      end
    end
  endfunction

  function automatic bit generation_done();
    foreach (flows[index]) begin
      if (flows[index].packets_left > 0) return 1'b0;
    end
    for (int engine = 0; engine < ENGINES; engine++) begin
      if (job_queue[engine].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ==========================================================================
  // Job presentation
  // ==========================================================================
  function automatic logic [EL_JOB_W-1:0] pack_job(job_t item);
    logic [EL_JOB_W-1:0] value;
    stream_t stream;
    stream = item.stream;
    value = '0;
    value[EL_JOB_PKT_LSB+:EL_PKT_ID_W] = EL_PKT_ID_W'(item.pkt);
    value[EL_JOB_FLOW_LSB+:EL_FLOW_W] = EL_FLOW_W'(stream.flow);
    value[EL_JOB_DIR_LSB] = 1'(stream.dir);
    value[EL_JOB_DFA_LSB+:EL_DFA_IDX_W] = EL_DFA_IDX_W'(stream.dfa);
    value[EL_JOB_OFF_LSB+:EL_OFF_W] = EL_OFF_W'(item.off);
    value[EL_JOB_LEN_LSB+:EL_LEN_W] = EL_LEN_W'(item.len);
    value[EL_JOB_SOFF_LSB+:32] = 32'(item.soff);
    value[EL_JOB_GEN_LSB+:EL_GEN_W] = EL_GEN_W'(stream.gen);
    value[EL_JOB_EPOCH_LSB+:EL_EPOCH_W] = EL_EPOCH_W'(item.epoch);
    value[EL_JOB_RESTART_LSB] = item.restart;
    if (stream.ctx_valid && stream.ctx_gen == stream.gen && stream.ctx_epoch == item.epoch) begin
      value[EL_JOB_SVALID_LSB] = 1'b1;
      value[EL_JOB_STATE_LSB+:EL_STATE_W] = EL_STATE_W'(stream.ctx_addr);
    end
    value[EL_JOB_TAG_LSB+:EL_JOB_TAG_W] = EL_JOB_TAG_W'(item.tag);
    return value;
  endfunction

  bit [ENGINES-1:0] job_taken;
  bit flows_ready;

  // Every engine has its own job bus, so several offers may be open at once
  always @(negedge clk) begin
    for (int engine = 0; engine < ENGINES; engine++) begin
      if (job_taken[engine]) begin
        void'(job_queue[engine].pop_front());
        presenting[engine] = 1'b0;
        job_valid[engine] <= 1'b0;
      end
    end
    if (rst_n && flows_ready) begin
      generate_jobs();
      for (int engine = 0; engine < ENGINES; engine++) begin
        if (!presenting[engine] && job_queue[engine].size() != 0 && $urandom_range(
                99
            ) < ready_percent + 10) begin
          presenting[engine] = 1'b1;
          job[engine*EL_JOB_W+:EL_JOB_W] <= pack_job(job_queue[engine][0]);
          job_valid[engine] <= 1'b1;
        end
      end
    end
  end

  int jobs_together;

  always @(posedge clk) begin
    job_taken <= presenting & job_valid & job_ready;
    if ($countones(job_valid & job_ready) > 1) begin
      jobs_together <= jobs_together + 1;
    end
  end

  // ==========================================================================
  // Packet buffer read port
  // ==========================================================================
  always @(posedge clk) begin
    if (pbuf_rd_valid && pbuf_rd_ready) begin
      pbuf_read_t read;
      if (cell_owner[pbuf_rd_cell] < 0) begin
        fail($sformatf("payload read of free cell_id %0d", pbuf_rd_cell));
      end
      read.cell_id = int'(pbuf_rd_cell);
      read.word = int'(pbuf_rd_word);
      read.tag = int'(pbuf_rd_tag);
      read.due = cycle + longint'(pbuf_latency) + longint'($urandom_range(pbuf_latency));
      if (pbuf_reads.size() != 0 && read.due < pbuf_reads[$].due) begin
        read.due = pbuf_reads[$].due;
      end
      pbuf_reads.push_back(read);
    end
  end

  always @(negedge clk) begin
    pbuf_rd_ready  <= (mode == "perf") ? 1'b1 : ($urandom_range(99) < ready_percent);
    match_ready    <= (mode == "perf") ? 1'b1 : ($urandom_range(99) < ready_percent);
    end_ready      <= (mode == "perf") ? 1'b1 : ($urandom_range(99) < ready_percent);
    pbuf_rsp_valid <= 1'b0;
    if (pbuf_reads.size() != 0 && pbuf_reads[0].due <= cycle) begin
      pbuf_read_t read;
      logic [255:0] data;
      read = pbuf_reads.pop_front();
      for (int lane = 0; lane < 32; lane++) begin
        data[lane*8+:8] = cell_bytes[read.cell_id][read.word*32+lane];
      end
      pbuf_rsp_valid <= 1'b1;
      pbuf_rsp_data  <= data;
      pbuf_rsp_next  <= EL_CELL_W'(cell_next[read.cell_id]);
      pbuf_rsp_tag   <= EL_PRD_TAG_W'(read.tag);
    end
  end

  // ==========================================================================
  // Match and record checks
  // ==========================================================================
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      bytes_total <= bytes_total + longint'(cnt_bytes);
      if (cycle >= longint'(measure_start) &&
          cycle < longint'(measure_start) + longint'(measure_cycles)) begin
        bytes_measured <= bytes_measured + longint'(cnt_bytes);
      end
    end

    if (match_valid && match_ready) begin
      int key;
      stream_t stream;
      key = stream_key(
        int'(match[EL_MATCH_FLOW_LSB+:EL_FLOW_W]),
        int'(match[EL_MATCH_DIR_LSB]),
        int'(match[EL_MATCH_DFA_LSB+:EL_DFA_IDX_W])
      );
      matches_seen++;
      if (!streams.exists(key)) begin
        fail($sformatf("match for unknown stream %h", key));
      end else begin
        stream = streams[key];
        if (stream.exp_matches.size() == 0) begin
          fail($sformatf(
               "unexpected match flow %0d dfa %0d rule %0d offset %0d",
               stream.flow,
               stream.dfa,
               match[EL_MATCH_RULE_LSB+:EL_RULE_W],
               match[EL_MATCH_SOFF_LSB+:32]
               ));
        end else begin
          exp_match_t expected;
          expected = stream.exp_matches.pop_front();
          if (int'(match[EL_MATCH_RULE_LSB+:EL_RULE_W]) != expected.rule ||
              match[EL_MATCH_SOFF_LSB+:32] != 32'(expected.soff) ||
              int'(match[EL_MATCH_PKT_LSB+:EL_PKT_ID_W]) != expected.pkt ||
              int'(match[EL_MATCH_GEN_LSB+:EL_GEN_W]) != stream.gen) begin
            fail($sformatf(
                 "match flow %0d dfa %0d: rule %0d offset %0d pkt %0d, expected rule %0d offset %0d pkt %0d",
                 stream.flow,
                 stream.dfa,
                 match[EL_MATCH_RULE_LSB+:EL_RULE_W],
                 match[EL_MATCH_SOFF_LSB+:32],
                 match[EL_MATCH_PKT_LSB+:EL_PKT_ID_W],
                 expected.rule,
                 32'(expected.soff),
                 expected.pkt
                 ));
            $display("  job %0d", expected.job);
          end
        end
      end
    end

    if (end_valid && end_ready) begin
      int key;
      int state;
      stream_t stream;
      key = stream_key(
        int'(end_rec[EL_END_FLOW_LSB+:EL_FLOW_W]),
        int'(end_rec[EL_END_DIR_LSB]),
        int'(end_rec[EL_END_DFA_LSB+:EL_DFA_IDX_W])
      );
      if (!streams.exists(key)) begin
        fail($sformatf("record for unknown stream %h", key));
      end else begin
        stream = streams[key];
        state  = state_of(stream.gen, stream.dfa, int'(end_rec[EL_END_STATE_LSB+:EL_IMG_ADDR_W]));
        if (end_rec[EL_END_KIND_LSB] == EL_END_KIND_JOB[0]) begin
          exp_end_t expected;
          if (stream.exp_ends.size() == 0) begin
            fail($sformatf("unexpected job end for flow %0d dfa %0d", stream.flow, stream.dfa));
          end else begin
            expected = stream.exp_ends.pop_front();
            if (stream.exp_matches.size() != 0 && stream.exp_matches[0].job <= expected.job) begin
              fail($sformatf(
                   "job end of flow %0d dfa %0d before its exp_matches", stream.flow, stream.dfa));
            end
            if (int'(end_rec[EL_END_TAG_LSB+:EL_JOB_TAG_W]) != expected.tag ||
                int'(end_rec[EL_END_PKT_LSB+:EL_PKT_ID_W]) != expected.pkt ||
                int'(end_rec[EL_END_EPOCH_LSB+:EL_EPOCH_W]) != expected.epoch ||
                state != expected.state) begin
              fail($sformatf(
                   "job end flow %0d dfa %0d: tag %0d pkt %0d state %0d, expected tag %0d pkt %0d state %0d",
                   stream.flow,
                   stream.dfa,
                   end_rec[EL_END_TAG_LSB+:EL_JOB_TAG_W],
                   end_rec[EL_END_PKT_LSB+:EL_PKT_ID_W],
                   state,
                   expected.tag,
                   expected.pkt,
                   expected.state
                   ));
            end
            stream.end_state = expected.state;
            stream.end_epoch = expected.epoch;
            stream.ended++;
            jobs_ended++;
            if (packets.exists(expected.pkt)) begin
              packets[expected.pkt].jobs_left--;
              if (packets[expected.pkt].jobs_left == 0) begin
                foreach (packets[expected.pkt].cells[index]) begin
                  cell_owner[packets[expected.pkt].cells[index]] = -1;
                  free_cells.push_back(packets[expected.pkt].cells[index]);
                end
                packets.delete(expected.pkt);
              end
            end
          end
        end else begin
          leaves_seen++;
          stream.leaves++;
          if (stream.ended == 0) begin
            fail($sformatf("leave of flow %0d dfa %0d before any job end", stream.flow, stream.dfa
                 ));
          end else if (state != stream.end_state ||
                       int'(end_rec[EL_END_EPOCH_LSB+:EL_EPOCH_W]) != stream.end_epoch) begin
            fail($sformatf(
                 "leave flow %0d dfa %0d: state %0d, expected %0d",
                 stream.flow,
                 stream.dfa,
                 state,
                 stream.end_state
                 ));
          end
          stream.ctx_valid = 1'b1;
          stream.ctx_addr  = int'(end_rec[EL_END_STATE_LSB+:EL_IMG_ADDR_W]);
          stream.ctx_gen   = int'(end_rec[EL_END_GEN_LSB+:EL_GEN_W]);
          stream.ctx_epoch = int'(end_rec[EL_END_EPOCH_LSB+:EL_EPOCH_W]);
        end
      end
    end
  end

  // ==========================================================================
  // Start modes per engine
  // ==========================================================================
  int mode_count[ENGINES][3];

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_probe
    always @(posedge clk) begin
      if (rst_n && (|u_dut.g_engine[engine].u_engine.ctx_start)) begin
        mode_count[engine][u_dut.g_engine[engine].u_engine.start_mode]++;
      end
    end
  end

  // ==========================================================================
  // Rule-memory request and grant counts
  // ==========================================================================
  longint rm_requests;
  longint rm_grants;
  longint rm_kind[6];
  longint rm_held;
  longint held_total;

  always @(posedge clk) begin
    if (rst_n && cycle >= longint'(measure_start) &&
        cycle < longint'(measure_start) + longint'(measure_cycles)) begin
      rm_requests <= rm_requests + longint'($countones(u_dut.rm_valid));
      rm_grants   <= rm_grants + longint'($countones(u_dut.rm_grant));
    end
  end

  // Lookups that wait for the root store instead of issuing from stage D
  longint root_waits;

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_root_wait
    for (genvar context_index = 0; context_index < EL_CONTEXTS; context_index++) begin : g_context
      always @(posedge clk) begin
        if (rst_n && u_dut.g_engine[engine].u_engine.g_ctx[context_index].u_ctx.lookup_wait &&
            u_dut.g_engine[engine].u_engine.g_ctx[context_index].u_ctx.bypass_blocked &&
            u_dut.g_engine[engine].u_engine.g_ctx[context_index].u_ctx.pf_valid &&
            cycle >= longint'(measure_start) &&
            cycle < longint'(measure_start) + longint'(measure_cycles)) begin
          root_waits++;
        end
      end
    end
  end

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_kind
    always @(posedge clk) begin
      if (rst_n && u_dut.g_engine[engine].u_engine.d_valid && cycle >= longint'(measure_start) &&
          cycle < longint'(measure_start) + longint'(measure_cycles)) begin
        rm_kind[u_dut.g_engine[engine].u_engine.d_kind]++;
      end
      if (rst_n && u_dut.g_engine[engine].u_engine.a_valid &&
          u_dut.g_engine[engine].u_engine.a_hit) begin
        held_total++;
        if (cycle >= longint'(measure_start) &&
            cycle < longint'(measure_start) + longint'(measure_cycles)) begin
          rm_held++;
        end
      end
    end
  end

  // ==========================================================================
  // Engine 0 trace
  // ==========================================================================
  bit trace;
  always @(posedge clk) begin
    if (trace && rld_valid && rld_target) begin
      $display("%0d rld hdr ready %0d gen %0d dfa %0d", cycle, rld_ready, rld_gen, rld_dfa);
    end
    if (trace && (|u_dut.g_engine[0].u_engine.ctx_start)) begin
      $display("%0d start %b mode %0d state %0d flow %0d dfa %0d", cycle,
               u_dut.g_engine[0].u_engine.ctx_start, u_dut.g_engine[0].u_engine.start_mode,
               u_dut.g_engine[0].u_engine.start_state,
               u_dut.g_engine[0].u_engine.start_job[EL_JOB_FLOW_LSB+:EL_FLOW_W],
               u_dut.g_engine[0].u_engine.start_job[EL_JOB_DFA_LSB+:EL_DFA_IDX_W]);
    end
    if (trace && u_dut.g_engine[0].u_engine.rec_push) begin
      $display("%0d record %h", cycle, u_dut.g_engine[0].u_engine.rec_data[129:0]);
    end
    if (trace && $test$plusargs("ptrace") && cycle > 30000 && cycle < 30060) begin
      $display(
          "%0d a %0d/%0d g %0d x %0d/%0d d %0d/%0d k%0d | need %0d%0d%0d%0d req %b pf %b%b%b%b",
          cycle, u_dut.g_engine[0].u_engine.a_valid, u_dut.g_engine[0].u_engine.a_ctx,
          u_dut.g_engine[0].u_engine.rm_grant, u_dut.g_engine[0].u_engine.x_valid,
          u_dut.g_engine[0].u_engine.x_ctx, u_dut.g_engine[0].u_engine.d_valid,
          u_dut.g_engine[0].u_engine.d_ctx, u_dut.g_engine[0].u_engine.d_kind,
          u_dut.g_engine[0].u_engine.g_ctx[0].u_ctx.ctx_need,
          u_dut.g_engine[0].u_engine.g_ctx[1].u_ctx.ctx_need,
          u_dut.g_engine[0].u_engine.g_ctx[2].u_ctx.ctx_need,
          u_dut.g_engine[0].u_engine.g_ctx[3].u_ctx.ctx_need,
          u_dut.g_engine[0].u_engine.ctx_req_valid,
          u_dut.g_engine[0].u_engine.g_ctx[0].u_ctx.pf_valid,
          u_dut.g_engine[0].u_engine.g_ctx[1].u_ctx.pf_valid,
          u_dut.g_engine[0].u_engine.g_ctx[2].u_ctx.pf_valid,
          u_dut.g_engine[0].u_engine.g_ctx[3].u_ctx.pf_valid);
    end
    if (trace && u_dut.g_engine[0].u_engine.d_valid && $test$plusargs("dtrace")) begin
      $display("%0d d ctx %0d kind %0d addr %0d pairs %0d skip %0d word %h", cycle,
               u_dut.g_engine[0].u_engine.d_ctx, u_dut.g_engine[0].u_engine.d_kind,
               u_dut.g_engine[0].u_engine.d_addr,
               u_dut.g_engine[0].u_engine.d_data[EL_IMG_ENT_PAIRS_LSB+:EL_IMG_ENT_PAIRS_W],
               u_dut.g_engine[0].u_engine.d_skip, u_dut.g_engine[0].u_engine.d_data[63:0]);
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    if (!$value$plusargs("mode=%s", mode)) mode = "basic";
    if (!$value$plusargs("payload=%s", payload_kind)) payload_kind = "mixed";
    if (!$value$plusargs("img0=%s", image_dir[0])) image_dir[0] = "build/dfa/basic";
    if (!$value$plusargs("img1=%s", image_dir[1])) image_dir[1] = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 400000;
    if (!$value$plusargs("engines=%d", engines_used)) engines_used = ENGINES;
    if (!$value$plusargs("flows=%d", flows_per_engine)) flows_per_engine = 4;
    if (!$value$plusargs("packets=%d", packets_per_flow)) packets_per_flow = 6;
    if (!$value$plusargs("dfas=%d", dfas_per_flow)) dfas_per_flow = 4;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 70;
    if (!$value$plusargs("latency=%d", pbuf_latency)) pbuf_latency = 4;
    if (!$value$plusargs("resume=%d", resume_percent)) resume_percent = 30;
    if (!$value$plusargs("epoch=%d", epoch_percent)) epoch_percent = 3;
    if (!$value$plusargs("gen1=%d", gen1_percent)) gen1_percent = 30;
    if (!$value$plusargs("measure=%d", measure_cycles)) measure_cycles = 0;
    if (!$value$plusargs("length=%d", length_limit)) length_limit = 1460;
    target_rate = 0.75;
    trace = $test$plusargs("trace");
    if ($test$plusargs("samples")) begin
      read_words({image_dir[0], "/samples.hex"}, samples);
    end
    void'($urandom(seed));

    clk = 1'b0;
    rst_n = 1'b0;
    job_valid = '0;
    job = '0;
    end_ready = 1'b0;
    match_ready = 1'b0;
    pbuf_rd_ready = 1'b0;
    pbuf_rsp_valid = 1'b0;
    pbuf_rsp_data = '0;
    pbuf_rsp_next = '0;
    pbuf_rsp_tag = '0;
    rld_valid = 1'b0;
    rld_target = 1'b0;
    rld_gen = '0;
    rld_dfa = '0;
    rld_addr = '0;
    rld_data = '0;
    rld_taken = 1'b0;
    rm_requests = 0;
    rm_grants = 0;
    rm_kind = '{0, 0, 0, 0, 0, 0};
    rm_held = 0;
    root_waits = 0;
    held_total = 0;
    errors = 0;
    cycle = 0;
    bytes_measured = 0;
    bytes_total = 0;
    presenting = '0;
    flows_ready = 1'b0;
    job_taken = '0;
    jobs_together = 0;
    for (int cell_id = 0; cell_id < CELLS; cell_id++) begin
      cell_owner[cell_id] = -1;
      cell_next[cell_id]  = 0;
      free_cells.push_back(cell_id);
    end

    repeat (5) @(negedge clk);
    if (job_ready != '0 || rld_ready) begin
      fail("ports ready during reset");
    end
    rst_n = 1'b1;

    // first cycle after reset: a header write is accepted
    @(negedge clk);
    load_image(0);
    if (image_dir[1] != "") load_image(1);
    make_flows();
    flows_ready = 1'b1;
    foreach (flows[index]) begin
      foreach (flows[index].streams[number]) begin
        flows[index].streams[number].ended = 0;
      end
    end
    $display("mode %s payload %s: %0d flows on %0d engines, %0d packets each, %0d saved starts",
             mode, payload_kind, flows.size(), engines_used, packets_per_flow, resumes_given);
    measure_start = int'(cycle) + 2000;

    // run until every job ended and the engines went idle
    while (!(generation_done() && (presenting == '0) && jobs_ended == jobs_made && idle)) begin
      @(negedge clk);
      if (cycle > longint'(max_cycles)) begin
        $display("FAIL: watchdog at cycle %0d, %0d of %0d jobs ended", cycle, jobs_ended,
                 jobs_made);
        $fatal(1);
      end
    end

    // every stream left its table with its last state
    foreach (streams[key]) begin
      stream_t stream;
      stream = streams[key];
      if (stream.exp_matches.size() != 0) begin
        fail($sformatf(
             "flow %0d dfa %0d: %0d exp_matches missing, first rule %0d offset %0d",
             stream.flow,
             stream.dfa,
             stream.exp_matches.size(),
             stream.exp_matches[0].rule,
             32'(stream.exp_matches[0].soff)
             ));
      end
      if (stream.exp_ends.size() != 0) begin
        fail($sformatf(
             "flow %0d dfa %0d: %0d job exp_ends missing",
             stream.flow,
             stream.dfa,
             stream.exp_ends.size()
             ));
      end
      if (stream.ended != 0 && stream.leaves == 0) begin
        fail($sformatf("flow %0d dfa %0d never left its table", stream.flow, stream.dfa));
      end
    end

    $display("%0d jobs, %0d matches, %0d leave records, %0d bytes in %0d cycles", jobs_made,
             matches_seen, leaves_seen, bytes_total, cycle);
    begin
      int starts[3];
      starts = '{0, 0, 0};
      for (int engine = 0; engine < ENGINES; engine++) begin
        for (int kind = 0; kind < 3; kind++) starts[kind] += mode_count[engine][kind];
      end
      $display("starts: %0d from the root set, %0d resumed, %0d from the live set", starts[0],
               starts[1], starts[2]);
      $display("cycles with jobs taken by several engines: %0d", jobs_together);
      $display("entry lookups served by the held word: %0d", held_total);
      if (mode == "basic" && held_total == 0) begin
        fail("held entry word never reused");
      end
      if (engines_used > 1 && jobs_together == 0) begin
        fail("jobs never taken by several engines in one cycle");
      end
      if (mode == "basic" && starts[1] == 0) begin
        fail("resumed starts not exercised");
      end
      if (mode == "basic" && flows_per_engine * dfas_per_flow <= EL_DFA_TABLE && starts[2] == 0) begin
        fail("live-set starts not exercised");
      end
    end
    if (measure_cycles != 0) begin
      real rate;
      rate = real'(bytes_measured) / real'(measure_cycles) / real'(engines_used);
      $display("throughput: %0.3f bytes per cycle per engine over %0d cycles (target %0.2f)", rate,
               measure_cycles, target_rate);
      $display("rule memory: %0.3f requests and %0.3f grants per engine per cycle",
               real'(rm_requests) / real'(measure_cycles) / real'(engines_used),
               real'(rm_grants) / real'(measure_cycles) / real'(engines_used));
      $display("responses by kind: entry %0d, overflow %0d, full %0d, match %0d, resume %0d+%0d",
               rm_kind[0], rm_kind[1], rm_kind[3], rm_kind[2], rm_kind[4], rm_kind[5]);
      $display("entry lookups served by the held word in the window: %0d", rm_held);
      $display("lookups that waited for the root store in the window: %0d", root_waits);
      if (rate < target_rate) begin
        fail($sformatf("throughput %0.3f below the target %0.2f", rate, target_rate));
      end
    end
    if (errors != 0) begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
