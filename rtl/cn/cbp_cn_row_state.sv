// Row states of the check-node array. Each of the two merge ports takes the reduction of one
// row tag, reads its row (or starts from the neutral state at the row's first piece), merges
// and writes the row back in the same cycle, so a row hit again in the next cycle reads the
// fresh state straight from the flops. The two read ports serve the variable-node pass.
module cbp_cn_row_state
  import cbp_pkg::*;
#(
    parameter int unsigned PORTS = 2
) (
    input logic clk,

    // Merge ports, one cycle after the slot reduction
    input  logic [PORTS-1:0]                                  merge_en,
    input  logic [PORTS-1:0]                                  merge_first,
    input  logic [PORTS-1:0][MB_MAX-1:0]                      merge_row_sel,
    input  logic [PORTS-1:0][       1:0][ZMAX-1:0][MAG_W-1:0] half_min1,
    input  logic [PORTS-1:0][       1:0][ZMAX-1:0][MAG_W-1:0] half_min2,
    input  logic [PORTS-1:0][       1:0][ZMAX-1:0][COL_W-1:0] half_idx,
    input  logic [PORTS-1:0][  ZMAX-1:0]                      sign_xor,
    input  logic [PORTS-1:0][  ZMAX-1:0]                      hd_xor,
    input  logic [PORTS-1:0][  ZMAX-1:0]                      syndrome_row,
    output logic [PORTS-1:0][  ZMAX-1:0]                      hd_parity,

    // Variable-node reads
    input  logic [PORTS-1:0][ROW_W-1:0]            read_row,
    output logic [PORTS-1:0][ ZMAX-1:0][MAG_W-1:0] read_min1,
    output logic [PORTS-1:0][ ZMAX-1:0][MAG_W-1:0] read_min2,
    output logic [PORTS-1:0][ ZMAX-1:0][COL_W-1:0] read_idx,
    output logic [PORTS-1:0][ ZMAX-1:0]            read_parity
);

  localparam logic [MAG_W-1:0] MAG_NEUTRAL = MAG_W'(MSG_MAX);

  typedef logic [ZMAX-1:0][MAG_W-1:0] mag_word_t;
  typedef logic [ZMAX-1:0][COL_W-1:0] idx_word_t;

  // Row state flops
  mag_word_t [MB_MAX-1:0]           min1_q;
  mag_word_t [MB_MAX-1:0]           min2_q;
  idx_word_t [MB_MAX-1:0]           idx_q;
  logic      [MB_MAX-1:0][ZMAX-1:0] parity_q;
  logic      [MB_MAX-1:0][ZMAX-1:0] hd_parity_q;

  mag_word_t [ PORTS-1:0]           base_min1;
  mag_word_t [ PORTS-1:0]           base_min2;
  idx_word_t [ PORTS-1:0]           base_idx;
  logic      [ PORTS-1:0][ZMAX-1:0] base_parity;
  logic      [ PORTS-1:0][ZMAX-1:0] base_hd_parity;

  mag_word_t [ PORTS-1:0]           piece_min1;
  mag_word_t [ PORTS-1:0]           piece_min2;
  idx_word_t [ PORTS-1:0]           piece_idx;

  mag_word_t [ PORTS-1:0]           new_min1;
  mag_word_t [ PORTS-1:0]           new_min2;
  idx_word_t [ PORTS-1:0]           new_idx;
  logic      [ PORTS-1:0][ZMAX-1:0] new_parity;

  // Merge read, or the neutral state at a first piece
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      base_min1[port] = '0;
      base_min2[port] = '0;
      base_idx[port] = '0;
      base_parity[port] = '0;
      base_hd_parity[port] = '0;
      for (int row = 0; row < MB_MAX; row++) begin
        base_min1[port] = base_min1[port] |
            (min1_q[row] & {(ZMAX * MAG_W) {merge_row_sel[port][row]}});
        base_min2[port] = base_min2[port] |
            (min2_q[row] & {(ZMAX * MAG_W) {merge_row_sel[port][row]}});
        base_idx[port] = base_idx[port] |
            (idx_q[row] & {(ZMAX * COL_W) {merge_row_sel[port][row]}});
        base_parity[port] = base_parity[port] | (parity_q[row] & {ZMAX{merge_row_sel[port][row]}});
        base_hd_parity[port] = base_hd_parity[port] |
            (hd_parity_q[row] & {ZMAX{merge_row_sel[port][row]}});
      end
      if (merge_first[port]) begin
        base_min1[port] = {ZMAX{MAG_NEUTRAL}};
        base_min2[port] = {ZMAX{MAG_NEUTRAL}};
        base_idx[port] = '0;
        base_parity[port] = syndrome_row[port];
        base_hd_parity[port] = syndrome_row[port];
      end
    end
  end

  // Last tree level, then the merge with the stored row
  for (genvar port = 0; port < PORTS; port++) begin : g_port
    for (genvar lane = 0; lane < ZMAX; lane++) begin : g_lane
      cbp_cn_min_merge u_piece (
          .a_min1(half_min1[port][0][lane]),
          .a_min2(half_min2[port][0][lane]),
          .a_idx(half_idx[port][0][lane]),
          .b_min1(half_min1[port][1][lane]),
          .b_min2(half_min2[port][1][lane]),
          .b_idx(half_idx[port][1][lane]),
          .min1(piece_min1[port][lane]),
          .min2(piece_min2[port][lane]),
          .idx(piece_idx[port][lane])
      );

      cbp_cn_min_merge u_row (
          .a_min1(base_min1[port][lane]),
          .a_min2(base_min2[port][lane]),
          .a_idx(base_idx[port][lane]),
          .b_min1(piece_min1[port][lane]),
          .b_min2(piece_min2[port][lane]),
          .b_idx(piece_idx[port][lane]),
          .min1(new_min1[port][lane]),
          .min2(new_min2[port][lane]),
          .idx(new_idx[port][lane])
      );
    end

    assign new_parity[port] = base_parity[port] ^ sign_xor[port];
    assign hd_parity[port]  = base_hd_parity[port] ^ hd_xor[port];
  end

  // Write back, port 0 first; the two ports never hit one row in one cycle
  always_ff @(posedge clk) begin
    for (int row = 0; row < MB_MAX; row++) begin
      for (int port = PORTS - 1; port >= 0; port--) begin
        if (merge_en[port] && merge_row_sel[port][row]) begin
          min1_q[row]      <= new_min1[port];
          min2_q[row]      <= new_min2[port];
          idx_q[row]       <= new_idx[port];
          parity_q[row]    <= new_parity[port];
          hd_parity_q[row] <= hd_parity[port];
        end
      end
    end
  end

  // Variable-node reads
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      read_min1[port]   = '0;
      read_min2[port]   = '0;
      read_idx[port]    = '0;
      read_parity[port] = '0;
      for (int row = 0; row < MB_MAX; row++) begin
        read_min1[port] = read_min1[port] |
            (min1_q[row] & {(ZMAX * MAG_W) {read_row[port] == ROW_W'(row)}});
        read_min2[port] = read_min2[port] |
            (min2_q[row] & {(ZMAX * MAG_W) {read_row[port] == ROW_W'(row)}});
        read_idx[port] = read_idx[port] |
            (idx_q[row] & {(ZMAX * COL_W) {read_row[port] == ROW_W'(row)}});
        read_parity[port] = read_parity[port] |
            (parity_q[row] & {ZMAX{read_row[port] == ROW_W'(row)}});
      end
    end
  end

endmodule
