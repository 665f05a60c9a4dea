// Unit testbench of cbp_cn_array. Random codes, schedules and messages go in, and every c2v
// word, row-ready bit and check result is compared with a reference that walks the edges of
// each check with plain loops, as the specification's arithmetic is written.
module tb_cn_array;
  import cbp_pkg::*;

  localparam int TAGS = 2;
  localparam int MAX_PACKETS = 160;
  localparam int PAD_LIMIT = 120;
  localparam int NO_BLOCK = -1;
  localparam int DECODES_DEFAULT = 300;
  localparam int SEED_DEFAULT = 1;
  localparam int ALPHA_SHIFT = 4;
  localparam int ROW_WORDS = COL_WEIGHT_MAX;

  typedef logic [SLOTS-1:0][ZMAX-1:0][MSG_W-1:0] msg_block_t;
  typedef logic [SLOTS-1:0][ZMAX-1:0] bit_block_t;

  typedef struct packed {
    logic [UNSAT_W-1:0] unsat;
    logic [ITER_W-1:0]  iter;
    logic [EPOCH_W-1:0] epoch;
  } check_t;

  typedef enum int {
    DATA_UNIFORM,
    DATA_SATURATED,
    DATA_TIES,
    DATA_MIXED
  } data_mode_e;

  logic clk;
  logic rst_n;

  cbp_cmd_if cmd_bus ();
  cbp_syn_if syn_bus ();
  cbp_v2c_if v2c_bus ();
  cbp_c2v_if c2v_bus ();
  cbp_check_if check_bus ();

  cbp_cn_array u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .cmd  (cmd_bus.unit),
      .syn  (syn_bus.cn),
      .v2c  (v2c_bus.cn),
      .c2v  (c2v_bus.cn),
      .check(check_bus.cn)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Random numbers
  longint unsigned rng_state;

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[63:32];
  endfunction

  function automatic int below(int limit);
    return int'(rand32() % $unsigned(limit));
  endfunction

  function automatic cbp_cmd_t random_cmd();
    logic [255:0] wide;
    for (int word = 0; word < 8; word++) begin
      wide[word*32+:32] = rand32();
    end
    return cbp_cmd_t'(wide[$bits(cbp_cmd_t)-1:0]);
  endfunction

  function automatic int msg_int(logic [MSG_W-1:0] value);
    return int'($signed(value));
  endfunction

  function automatic cbp_cmd_t idle_cmd();
    cbp_cmd_t value;
    value = random_cmd();
    value.valid = 1'b0;
    return value;
  endfunction

  function automatic int message_value(data_mode_e mode);
    case (mode)
      DATA_SATURATED: return below(2) != 0 ? MSG_MAX : -MSG_MAX;
      DATA_TIES: return below(5) - 2;
      DATA_MIXED: return below(4) != 0 ? (below(2) != 0 ? MSG_MAX : -MSG_MAX) : below(7) - 3;
      default: return below(2 * MSG_MAX + 1) - MSG_MAX;
    endcase
  endfunction

  // Code of the decode in flight
  int                                 code_z;
  int                                 code_mb;
  int                                 code_nb;
  int                                 block_count;
  int                                 block_row         [    NNZ_MAX];
  int                                 block_col         [    NNZ_MAX];
  int                                 block_slot        [    NNZ_MAX];
  int                                 block_addr        [    NNZ_MAX];
  int                                 alpha;
  logic       [ MB_MAX-1:0][ZMAX-1:0] syndrome;
  logic       [ MB_MAX-1:0]           row_used;
  cbp_ctx_t                           ctx;

  // Schedule, one packet per issue cycle
  int                                 packet_count;
  int                                 packet_block      [MAX_PACKETS] [SLOTS];
  int                                 packet_row        [MAX_PACKETS] [ TAGS];
  bit                                 packet_first      [MAX_PACKETS] [ TAGS];
  bit                                 packet_last       [MAX_PACKETS] [ TAGS];
  int                                 block_tag         [MAX_PACKETS] [SLOTS];

  // Reference state
  int                                 edge_v2c          [    NNZ_MAX] [ ZMAX];
  bit                                 edge_hd           [    NNZ_MAX] [ ZMAX];
  int                                 ref_c2v           [    NNZ_MAX] [ ZMAX];
  int                                 last_issue        [     MB_MAX];
  logic       [ MB_MAX-1:0]           ref_ready;

  // Expected outputs and delayed inputs, by cycle
  cbp_cmd_t                           cmd_at            [int];
  cbp_cmd_t                           v2c_cmd_at        [int];
  msg_block_t                         v2c_msg_at        [int];
  bit_block_t                         v2c_hd_at         [int];
  msg_block_t                         c2v_at            [int];
  check_t                             check_at          [int];
  logic       [ MB_MAX-1:0]           ready_set_at      [int];
  logic       [ MB_MAX-1:0]           ready_clear_at    [int];

  int                                 cycle;
  logic       [EPOCH_W-1:0]           epoch;
  cbp_cmd_t                           drive_cmd;
  int                                 reset_cycles_left;
  int                                 skip_c2v_until;
  longint                             check_count;
  int                                 pass_count;
  int                                 result_count;
  int                                 stale_count;
  int                                 tight_count;
  int                                 repeat_count;
  int                                 reset_count;

  // Output comparison of the current cycle
  task automatic check_outputs();
    logic       [MB_MAX-1:0] set_bits;
    logic       [MB_MAX-1:0] clear_bits;
    msg_block_t              expected;

    set_bits   = ready_set_at.exists(cycle) ? ready_set_at[cycle] : '0;
    clear_bits = ready_clear_at.exists(cycle) ? ready_clear_at[cycle] : '0;
    ready_set_at.delete(cycle);
    ready_clear_at.delete(cycle);
    ref_ready = (ref_ready | set_bits) & ~clear_bits;

    if (reset_cycles_left > 0) begin
      return;
    end

    check_count++;
    if (check_bus.row_ready !== ref_ready) begin
      $fatal(1, "cycle %0d: row_ready %h, expected %h", cycle, check_bus.row_ready, ref_ready);
    end

    check_count++;
    if (check_at.exists(cycle)) begin
      if (check_bus.valid !== 1'b1) begin
        $fatal(1, "cycle %0d: no check result, expected U = %0d", cycle, check_at[cycle].unsat);
      end
      if (check_bus.unsat !== check_at[cycle].unsat || check_bus.iter !== check_at[cycle].iter ||
          check_bus.epoch !== check_at[cycle].epoch) begin
        $fatal(1, "cycle %0d: check U %0d iter %0d epoch %0d, expected U %0d iter %0d epoch %0d",
               cycle, check_bus.unsat, check_bus.iter, check_bus.epoch, check_at[cycle].unsat,
               check_at[cycle].iter, check_at[cycle].epoch);
      end
      check_at.delete(cycle);
      result_count++;
    end else if (check_bus.valid !== 1'b0) begin
      $fatal(1, "cycle %0d: unexpected check result", cycle);
    end

    if (cycle < skip_c2v_until) begin
      return;
    end
    if (cmd_at.exists(cycle - STG_C2V_CHK)) begin
      check_count++;
      if (c2v_bus.cmd !== cmd_at[cycle-STG_C2V_CHK]) begin
        $fatal(1, "cycle %0d: c2v command copy differs from the command of cycle %0d", cycle,
               cycle - STG_C2V_CHK);
      end
      cmd_at.delete(cycle - STG_C2V_CHK);
    end
    expected = c2v_at.exists(cycle) ? c2v_at[cycle] : '0;
    c2v_at.delete(cycle);

    // Lane loops are kept rolled here and below, which keeps the Verilator build to a minute
    /* verilator unroll_disable */
    for (int slot = 0; slot < SLOTS; slot++) begin
      /* verilator unroll_disable */
      for (int lane = 0; lane < ZMAX; lane++) begin
        check_count++;
        if (c2v_bus.c2v[slot][lane] !== expected[slot][lane]) begin
          $fatal(1, "cycle %0d: c2v slot %0d lane %0d is %0d, expected %0d", cycle, slot, lane,
                 msg_int(c2v_bus.c2v[slot][lane]), msg_int(expected[slot][lane]));
        end
      end
    end
  endtask

  // One clock cycle: compare outputs, drive inputs, advance
  task automatic tick();
    check_outputs();

    cmd_bus.cmd   = drive_cmd;
    cmd_at[cycle] = drive_cmd;
    if (v2c_cmd_at.exists(cycle)) begin
      v2c_bus.cmd = v2c_cmd_at[cycle];
      v2c_bus.v2c = v2c_msg_at[cycle];
      v2c_bus.hd  = v2c_hd_at[cycle];
      v2c_cmd_at.delete(cycle);
      v2c_msg_at.delete(cycle);
      v2c_hd_at.delete(cycle);
    end else begin
      v2c_bus.cmd = idle_cmd();
      /* verilator unroll_disable */
      for (int slot = 0; slot < SLOTS; slot++) begin
        /* verilator unroll_disable */
        for (int lane = 0; lane < ZMAX; lane++) begin
          v2c_bus.v2c[slot][lane] = MSG_W'(rand32());
          v2c_bus.hd[slot][lane]  = rand32() % 2 == 1;
        end
      end
    end
    rst_n = reset_cycles_left == 0;

    @(posedge clk);
    @(negedge clk);
    cycle++;
    if (reset_cycles_left > 0) begin
      reset_cycles_left--;
      if (reset_cycles_left == 0) begin
        skip_c2v_until = cycle + STG_C2V_CHK + 1;
      end
    end
    drive_cmd = idle_cmd();
  endtask

  // Reset in mid-traffic drops every pending expectation and clears row ready
  task automatic apply_reset(int cycles);
    cmd_at.delete();
    v2c_cmd_at.delete();
    v2c_msg_at.delete();
    v2c_hd_at.delete();
    c2v_at.delete();
    check_at.delete();
    ready_set_at.delete();
    ready_clear_at.delete();
    reset_count++;
    drive_cmd = '0;
    reset_cycles_left = cycles;
    tick();
    ref_ready = '0;
    while (reset_cycles_left > 0) begin
      drive_cmd = '0;
      check_count++;
      if (check_bus.row_ready !== '0 || check_bus.valid !== 1'b0) begin
        $fatal(1, "cycle %0d: row_ready or check valid set in reset", cycle);
      end
      tick();
    end
  endtask

  // Random code of up to 96 blocks with column weight at most 6
  task automatic generate_code();
    int style;
    int column_weight[NB_MAX];
    bit occupied[MB_MAX][NB_MAX];
    int place[NB_MAX];

    case (below(
        8
    ))
      0: code_z = 1;
      1: code_z = 17;
      2: code_z = 63;
      3: code_z = 64;
      default: code_z = 1 + below(ZMAX);
    endcase
    code_mb = 1 + below(MB_MAX);
    code_nb = 1 + below(NB_MAX);
    style   = below(4);
    if (style == 2) begin
      code_mb = MB_MAX;
      code_nb = NB_MAX;
    end

    block_count = 0;
    for (int col = 0; col < NB_MAX; col++) begin
      column_weight[col] = 0;
      for (int row = 0; row < MB_MAX; row++) begin
        occupied[row][col] = 1'b0;
      end
    end

    case (style)
      // Weight-one rows with a few extra blocks
      1: begin
        for (int row = 0; row < code_mb; row++) begin
          if (below(3) != 0) begin
            int col = below(code_nb);
            if (column_weight[col] < COL_WEIGHT_MAX) begin
              occupied[row][col] = 1'b1;
              column_weight[col]++;
            end
          end
        end
        for (int extra = below(4); extra > 0; extra--) begin
          int row = below(code_mb);
          int col = below(code_nb);
          if (!occupied[row][col] && column_weight[col] < COL_WEIGHT_MAX) begin
            occupied[row][col] = 1'b1;
            column_weight[col]++;
          end
        end
      end
      // Maximum size, 96 blocks of column weight 4
      2: begin
        for (int col = 0; col < code_nb; col++) begin
          while (column_weight[col] < 4) begin
            int row = below(code_mb);
            if (!occupied[row][col]) begin
              occupied[row][col] = 1'b1;
              column_weight[col]++;
            end
          end
        end
      end
      // A handful of blocks
      3: begin
        for (int tries = 1 + below(5); tries > 0; tries--) begin
          int row = below(code_mb);
          int col = below(code_nb);
          if (!occupied[row][col]) begin
            occupied[row][col] = 1'b1;
            column_weight[col]++;
          end
        end
      end
      default: begin
        for (int col = 0; col < code_nb; col++) begin
          int weight = below((code_mb < COL_WEIGHT_MAX ? code_mb : COL_WEIGHT_MAX) + 1);
          while (column_weight[col] < weight) begin
            int row = below(code_mb);
            if (!occupied[row][col]) begin
              occupied[row][col] = 1'b1;
              column_weight[col]++;
            end
          end
        end
      end
    endcase

    // Column map: a random permutation of the 24 bank words
    for (int n = 0; n < NB_MAX; n++) begin
      place[n] = n;
    end
    for (int n = NB_MAX - 1; n > 0; n--) begin
      int other = below(n + 1);
      int keep = place[n];
      place[n] = place[other];
      place[other] = keep;
    end

    row_used = '0;
    for (int col = 0; col < NB_MAX; col++) begin
      int position = 0;
      for (int row = 0; row < MB_MAX; row++) begin
        if (occupied[row][col] && block_count < NNZ_MAX) begin
          block_row[block_count]  = row;
          block_col[block_count]  = col;
          block_slot[block_count] = place[col] % SLOTS;
          block_addr[block_count] = (place[col] / SLOTS) * ROW_WORDS + position;
          position++;
          block_count++;
          row_used[row] = 1'b1;
        end
      end
    end

    alpha = below(ALPHA_MAX + 1);
    /* verilator unroll_disable */
    for (int row = 0; row < MB_MAX; row++) begin
      /* verilator unroll_disable */
      for (int lane = 0; lane < ZMAX; lane++) begin
        syndrome[row][lane] = (style == 3) ? (below(4) == 0) : (below(2) == 0);
      end
    end

    ctx = cbp_ctx_t'({rand32(), rand32(), rand32(), rand32(), rand32()});
    ctx.code.z = Z_W'(code_z);
    ctx.code.mb = ROW_W'(code_mb);
    ctx.code.nb = COL_W'(code_nb);
    ctx.code.nnz = NNZ_W'(block_count);
    ctx.code.row_used = row_used;
    ctx.settings.alpha = ALPHA_W'(alpha);
  endtask

  // Schedule: each packet holds pieces of up to two rows with at most one block per slot
  task automatic generate_schedule();
    int remaining[MB_MAX] [$];
    bit started  [MB_MAX];
    int previous [  TAGS];
    int left;

    for (int row = 0; row < MB_MAX; row++) begin
      remaining[row].delete();
      started[row] = 1'b0;
    end
    for (int block = 0; block < block_count; block++) begin
      remaining[block_row[block]].push_back(block);
    end
    for (int row = 0; row < MB_MAX; row++) begin
      remaining[row].shuffle();
    end
    left = block_count;
    previous = '{NO_BLOCK, NO_BLOCK};
    packet_count = 0;

    while (left > 0 || packet_count == 0) begin
      int rows[TAGS];
      bit [SLOTS-1:0] used;
      int swap;

      for (int slot = 0; slot < SLOTS; slot++) begin
        packet_block[packet_count][slot] = NO_BLOCK;
        block_tag[packet_count][slot] = 0;
      end
      for (int tag = 0; tag < TAGS; tag++) begin
        packet_row[packet_count][tag]   = NO_BLOCK;
        packet_first[packet_count][tag] = 1'b0;
        packet_last[packet_count][tag]  = 1'b0;
      end

      // All-PAD packets issue a command without rows
      if (left == 0 || (packet_count < PAD_LIMIT && below(25) == 0)) begin
        packet_count++;
        continue;
      end

      // First row, often the one just issued
      rows = '{NO_BLOCK, NO_BLOCK};
      if (previous[0] != NO_BLOCK && remaining[previous[0]].size() > 0 && below(3) == 0) begin
        rows[0] = previous[0];
      end else if (previous[1] != NO_BLOCK && remaining[previous[1]].size() > 0 && below(
              3
          ) == 0) begin
        rows[0] = previous[1];
      end else begin
        do rows[0] = below(MB_MAX); while (remaining[rows[0]].size() == 0);
      end

      // Second row
      if (below(4) != 0) begin
        int candidates[$];
        for (int row = 0; row < MB_MAX; row++) begin
          if (row != rows[0] && remaining[row].size() > 0) begin
            candidates.push_back(row);
          end
        end
        if (candidates.size() > 0) begin
          rows[1] = candidates[below(candidates.size())];
          foreach (candidates[n]) begin
            if (candidates[n] == previous[0] || candidates[n] == previous[1]) begin
              if (below(2) == 0) rows[1] = candidates[n];
            end
          end
        end
      end

      swap = below(2);
      used = '0;
      for (int piece = 0; piece < TAGS; piece++) begin
        int row = rows[piece];
        int limit;
        int taken = 0;
        int tag = piece ^ swap;
        int kept[$];
        if (row == NO_BLOCK) continue;
        limit = below(2) != 0 ? SLOTS : 1 + below(remaining[row].size());
        foreach (remaining[row][n]) begin
          int block = remaining[row][n];
          if (taken < limit && !used[block_slot[block]]) begin
            used[block_slot[block]] = 1'b1;
            packet_block[packet_count][block_slot[block]] = block;
            block_tag[packet_count][block_slot[block]] = tag;
            taken++;
          end else begin
            kept.push_back(block);
          end
        end
        if (taken == 0) continue;
        remaining[row] = kept;
        left -= taken;
        packet_row[packet_count][tag] = row;
        packet_first[packet_count][tag] = !started[row];
        packet_last[packet_count][tag] = remaining[row].size() == 0;
        started[row] = 1'b1;
      end
      previous = rows;
      packet_count++;
    end
  endtask

  // Command of one packet
  function automatic cbp_cmd_t packet_cmd(int packet, logic pass, logic [EPOCH_W-1:0] cmd_epoch,
                                          int iter);
    cbp_cmd_t value;
    value = random_cmd();
    value.valid = 1'b1;
    value.pass = pass;
    value.epoch = cmd_epoch;
    value.iter = ITER_W'(iter);
    value.pass_last = packet == packet_count - 1;
    for (int tag = 0; tag < TAGS; tag++) begin
      value.row_valid[tag] = packet_row[packet][tag] != NO_BLOCK;
      if (packet_row[packet][tag] != NO_BLOCK) begin
        value.row[tag]   = ROW_W'(packet_row[packet][tag]);
        value.first[tag] = packet_first[packet][tag];
        value.last[tag]  = packet_last[packet][tag];
      end
    end
    if (&value.row_valid && value.row[0] == value.row[1]) begin
      value.row[1] = ~value.row[0];
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      int block = packet_block[packet][slot];
      value.slot[slot].valid = block != NO_BLOCK;
      if (block != NO_BLOCK) begin
        value.slot[slot].tag  = block_tag[packet][slot] == 1;
        value.slot[slot].col  = COL_W'(block_col[block]);
        value.slot[slot].addr = ADDR_W'(block_addr[block]);
      end
    end
    return value;
  endfunction

  // Reference: every check of every block row, straight from the specification's arithmetic
  task automatic compute_reference(int iter, int last_cycle);
    int unsat = 0;
    for (int row = 0; row < code_mb; row++) begin
      for (int lane = 0; lane < code_z; lane++) begin
        int min1 = MSG_MAX + 1;
        int min2 = MSG_MAX;
        int idx = NO_BLOCK;
        bit parity = syndrome[row][lane];
        bit hd_parity = syndrome[row][lane];
        int m1;
        int m2;
        if (!row_used[row]) begin
          unsat += int'(syndrome[row][lane]);
          continue;
        end
        for (int block = 0; block < block_count; block++) begin
          if (block_row[block] == row) begin
            int magnitude = edge_v2c[block][lane] < 0 ? -edge_v2c[block][lane] :
                edge_v2c[block][lane];
            if (magnitude < min1) begin
              min1 = magnitude;
              idx  = block_col[block];
            end
            parity ^= edge_v2c[block][lane] < 0;
            hd_parity ^= edge_hd[block][lane];
          end
        end
        for (int block = 0; block < block_count; block++) begin
          if (block_row[block] == row && block_col[block] != idx) begin
            int magnitude = edge_v2c[block][lane] < 0 ? -edge_v2c[block][lane] :
                edge_v2c[block][lane];
            if (magnitude < min2) min2 = magnitude;
          end
        end
        unsat += int'(hd_parity);
        m1 = (alpha * min1) >> ALPHA_SHIFT;
        m2 = (alpha * min2) >> ALPHA_SHIFT;
        for (int block = 0; block < block_count; block++) begin
          if (block_row[block] == row) begin
            int magnitude = block_col[block] == idx ? m2 : m1;
            bit negative = parity ^ (edge_v2c[block][lane] < 0);
            ref_c2v[block][lane] = negative ? -magnitude : magnitude;
          end
        end
      end
    end
    check_at[last_cycle+L_CHK] = '{unsat: UNSAT_W'(unsat), iter: ITER_W'(iter), epoch: epoch};
  endtask

  // Check-node pass; returns its last issue cycle, or -1 when a reset cut it short
  task automatic cn_pass(bit live, int iter, data_mode_e mode, int reset_at, output int last_cycle);
    logic [EPOCH_W-1:0] cmd_epoch;
    cmd_epoch  = live ? epoch : epoch - EPOCH_W'(1 + below(3));
    last_cycle = -1;
    for (int packet = 0; packet < packet_count; packet++) begin
      cbp_cmd_t   value;
      msg_block_t data;
      bit_block_t hd;

      if (packet == reset_at) begin
        apply_reset(2 + below(3));
        last_cycle = -1;
        return;
      end
      if (below(20) == 0) tick();

      value = packet_cmd(packet, PASS_CN, cmd_epoch, iter);
      /* verilator unroll_disable */
      for (int slot = 0; slot < SLOTS; slot++) begin
        /* verilator unroll_disable */
        for (int lane = 0; lane < ZMAX; lane++) begin
          int number = value.slot[slot].valid ? message_value(mode) : int'(rand32() % 64);
          data[slot][lane] = MSG_W'(number);
          hd[slot][lane]   = below(2) == 1;
          if (live && value.slot[slot].valid) begin
            edge_v2c[packet_block[packet][slot]][lane] = number;
            edge_hd[packet_block[packet][slot]][lane]  = hd[slot][lane];
          end
        end
      end

      if (live) begin
        for (int tag = 0; tag < TAGS; tag++) begin
          int row = packet_row[packet][tag];
          if (row == NO_BLOCK) continue;
          if (packet > 0 && last_cycle == cycle - 1 &&
              (packet_row[packet-1][0] == row || packet_row[packet-1][1] == row)) begin
            repeat_count++;
          end
          if (packet_first[packet][tag]) begin
            if (!ready_clear_at.exists(cycle + 1)) ready_clear_at[cycle+1] = '0;
            ready_clear_at[cycle+1][row] = 1'b1;
          end
          if (packet_last[packet][tag]) begin
            if (!ready_set_at.exists(cycle + L_CN - 1)) ready_set_at[cycle+L_CN-1] = '0;
            ready_set_at[cycle+L_CN-1][row] = 1'b1;
            last_issue[row] = cycle;
          end
        end
      end

      v2c_cmd_at[cycle+STG_V2C] = value;
      v2c_msg_at[cycle+STG_V2C] = data;
      v2c_hd_at[cycle+STG_V2C] = hd;
      drive_cmd = value;
      last_cycle = cycle;
      tick();
    end
    if (live) begin
      compute_reference(iter, last_cycle);
      pass_count++;
    end else begin
      stale_count++;
    end
  endtask

  // Variable-node pass, each beat issued one cycle after its rows show ready
  task automatic vn_pass(bit live, int previous_cycle, output int last_cycle);
    logic [EPOCH_W-1:0] cmd_epoch;
    cmd_epoch  = live ? epoch : epoch - EPOCH_W'(1);
    last_cycle = previous_cycle;
    for (int packet = 0; packet < packet_count; packet++) begin
      cbp_cmd_t   value;
      msg_block_t expected;
      msg_block_t data;
      bit_block_t hd;
      int         start = last_cycle + 1;

      for (int tag = 0; tag < TAGS; tag++) begin
        int row = packet_row[packet][tag];
        if (row != NO_BLOCK && last_issue[row] + int'(L_CN) > start) begin
          start = last_issue[row] + L_CN;
        end
      end
      if (start > last_cycle + 1) tight_count++;
      if (below(10) == 0) start += below(3);
      while (cycle < start) tick();

      value = packet_cmd(packet, PASS_VN, cmd_epoch, below(256));
      expected = '0;
      /* verilator unroll_disable */
      for (int slot = 0; slot < SLOTS; slot++) begin
        int block = packet_block[packet][slot];
        /* verilator unroll_disable */
        for (int lane = 0; lane < ZMAX; lane++) begin
          data[slot][lane] = MSG_W'(rand32());
          hd[slot][lane]   = below(2) == 1;
          if (live && block != NO_BLOCK && lane < code_z) begin
            expected[slot][lane] = MSG_W'(ref_c2v[block][lane]);
          end
        end
      end
      if (live) c2v_at[cycle+STG_C2V_CHK] = expected;

      // The message store would not present a variable-node copy on v2c; we do, to check
      // that the array ignores it.
      v2c_cmd_at[cycle+STG_V2C] = value;
      v2c_msg_at[cycle+STG_V2C] = data;
      v2c_hd_at[cycle+STG_V2C] = hd;
      drive_cmd = value;
      last_cycle = cycle;
      tick();
    end
    if (!live) stale_count++;
  endtask

  // One decode: syndrome, opening pass, then iterations
  task automatic run_decode(bit with_reset);
    int passes;
    int last_cycle;
    int reset_pass;
    data_mode_e mode;

    generate_code();
    generate_schedule();
    epoch = epoch + EPOCH_W'(1);
    cmd_bus.epoch = epoch;
    cmd_bus.ctx = ctx;
    syn_bus.syndrome = syndrome;
    syn_bus.take = 1'b1;
    tick();
    syn_bus.take = 1'b0;
    for (int row = 0; row < MB_MAX; row++) begin
      syn_bus.syndrome[row] = {rand32(), rand32()};
    end
    repeat (D_INIT - 1) tick();

    passes = 1 + below(4);
    reset_pass = with_reset ? below(passes) : -1;
    for (int pass = 0; pass < passes; pass++) begin
      int reset_at = pass == reset_pass ? below(packet_count + 1) : -1;
      mode = data_mode_e'(below(4));
      cn_pass(1'b1, pass, mode, reset_at, last_cycle);
      if (last_cycle < 0) return;
      if (pass == passes - 1) break;

      // A stale check-node pass must leave row states, signs and ready untouched
      if (below(7) == 0) begin
        cn_pass(1'b0, pass, data_mode_e'(below(4)), -1, last_cycle);
      end

      if (below(7) == 0) begin
        // Restart: the epoch moves on and a variable-node pass of the old epoch still issues
        repeat (L_CHK + 1) tick();
        epoch = epoch + EPOCH_W'(1);
        cmd_bus.epoch = epoch;
        repeat (2) tick();
        vn_pass(1'b0, cycle, last_cycle);
        repeat (L_VN) tick();
      end else begin
        vn_pass(1'b1, last_cycle, last_cycle);
        while (cycle < last_cycle + 1 + below(L_VN + 1)) tick();
      end
    end
    repeat (L_CHK + 3) tick();
  endtask

  initial begin
    int decodes;
    int seed;

    if (!$value$plusargs("decodes=%d", decodes)) decodes = DECODES_DEFAULT;
    if (!$value$plusargs("seed=%d", seed)) seed = SEED_DEFAULT;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed);
    void'(rand32());

    cycle = 0;
    epoch = '0;
    ref_ready = '0;
    check_count = 0;
    pass_count = 0;
    result_count = 0;
    stale_count = 0;
    tight_count = 0;
    repeat_count = 0;
    reset_count = 0;
    skip_c2v_until = 0;
    reset_cycles_left = 0;
    rst_n = 1'b0;
    cmd_bus.cmd = '0;
    cmd_bus.sweep = '0;
    cmd_bus.epoch = '0;
    cmd_bus.ctx = '0;
    cmd_bus.colmap = '0;
    syn_bus.valid = 1'b0;
    syn_bus.job = '0;
    syn_bus.age = '0;
    syn_bus.take = 1'b0;
    syn_bus.syndrome = '0;
    for (int row = 0; row < MB_MAX; row++) last_issue[row] = 0;

    @(negedge clk);
    apply_reset(3);

    for (int decode = 0; decode < decodes; decode++) begin
      run_decode(below(12) == 0);
    end
    repeat (L_CHK + 3) tick();

    if (tight_count == 0 || repeat_count == 0 || stale_count == 0 || reset_count < 2) begin
      $fatal(
          1,
          "stimulus missed a case: %0d ready waits, %0d back-to-back rows, %0d stale, %0d resets",
          tight_count, repeat_count, stale_count, reset_count);
    end
    if (check_at.num() != 0 || c2v_at.num() != 0) begin
      $fatal(1, "%0d check results and %0d c2v words never compared", check_at.num(), c2v_at.num());
    end
    $write("tb_cn_array: PASS, %0d checks over %0d decodes, %0d passes, %0d check results, ",
           check_count, decodes, pass_count, result_count);
    $display("%0d ready waits, %0d back-to-back rows, %0d stale passes, %0d resets, %0d cycles",
             tight_count, repeat_count, stale_count, reset_count, cycle);
    $finish;
  end

endmodule
