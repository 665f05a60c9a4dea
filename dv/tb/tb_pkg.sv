// Shared state of the top-level testbench: case data, results and the syndrome log
// The case classes live next to the shared state they fill, not in files of their own.
// verilator lint_off DECLFILENAME
// Class members read only from other modules are reported as unused.
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNDRIVEN
package tb_pkg;

  localparam int unsigned COLS = 24;
  localparam int unsigned ROWS = 12;
  localparam int unsigned EXPORT_BEATS = 216;

  typedef logic [63:0] word_t;

  // Ports that take part in an access in the first cycle after reset
  typedef enum int unsigned {
    FIRST_AW,
    FIRST_W,
    FIRST_AR,
    FIRST_CFG,
    FIRST_SYN,
    FIRST_COR_READY,
    FIRST_POST_READY,
    FIRST_CYCLE_PORTS
  } first_cycle_t;

  // Result bookkeeping
  int unsigned checks = 0;
  // Latency of converged corrections, last syndrome beat to last correction beat
  longint converged_latency[$];
  longint max_latency = 0;

  function automatic real median(input longint sorted[$]);
    int unsigned n = sorted.size();
    if (n % 2 == 1) return real'(sorted[n/2]);
    return (real'(sorted[n/2-1]) + real'(sorted[n/2])) / 2.0;
  endfunction
  int unsigned errors = 0;
  string first_error = "";
  string case_name = "";

  function automatic void fail(input string message);
    errors++;
    if (errors == 1) first_error = message;
    if (errors <= 20) $display("ERROR: %s", message);
    // Mutant runs only need the verdict, and a broken design can take long to reach the watchdog
    if ($test$plusargs("stop_at_first_error")) begin
      $display("%s: FAIL stopped at the first error: %s", case_name, message);
      $fatal(1, "test failed");
    end
  endfunction

  function automatic void check(input bit condition, input string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  // Text helpers
  function automatic bit is_space(input byte character);
    return character == " " || character == "\t" || character == "\n" || character == "\r";
  endfunction

  function automatic void split(input string line, ref string tokens[$]);
    string token;
    tokens.delete();
    token = "";
    for (int i = 0; i < line.len(); i++) begin
      if (is_space(line[i])) begin
        if (token.len() > 0) tokens.push_back(token);
        token = "";
      end else begin
        token = {token, string'(line[i])};
      end
    end
    if (token.len() > 0) tokens.push_back(token);
  endfunction

  function automatic word_t hex_value(input string token);
    word_t value;
    value = '0;
    if ($sscanf(token, "%h", value) != 1) fail($sformatf("not a hex value: '%s'", token));
    return value;
  endfunction

  function automatic int dec_value(input string token);
    int value;
    value = 0;
    if ($sscanf(token, "%d", value) != 1) fail($sformatf("not a decimal value: '%s'", token));
    return value;
  endfunction

  // Reads a file into its non-comment, non-blank lines split into tokens
  class text_file;
    string path;
    bit found;
    string lines[$][$];

    function new(input string file_path);
      int fd;
      string line;
      string tokens[$];
      path = file_path;
      fd = $fopen(path, "r");
      found = fd != 0;
      if (!found) return;
      while ($fgets(
          line, fd
      ) > 0) begin
        split(line, tokens);
        if (tokens.size() == 0) continue;
        if (tokens[0].len() > 0 && tokens[0][0] == "#") continue;
        lines.push_back(tokens);
      end
      $fclose(fd);
    endfunction
  endclass

  // One syndrome packet as sent by the readout controller
  class syndrome_item;
    int unsigned seq;
    bit slot;
    int gap;
    int beats;
    int change;
    int batch;
    word_t rows[ROWS];
  endclass

  // One expected correction
  class correction_item;
    int unsigned seq;
    word_t status;
    word_t mask;
    word_t cols[COLS];
  endclass

  class export_item;
    int unsigned seq;
    word_t beats[EXPORT_BEATS];
  endclass

  // Base matrix of one code, from code_<slot>.txt
  class code_item;
    int z;
    int mb;
    int nb;
    int block_row  [$];
    int block_col  [$];
    int block_shift[$];

    // Syndrome bits of a correction, one word per block row
    function automatic void syndrome_of(input word_t cols[COLS], output word_t rows[ROWS]);
      for (int r = 0; r < ROWS; r++) rows[r] = '0;
      foreach (block_row[n]) begin
        for (int i = 0; i < z; i++) begin
          rows[block_row[n]][i] ^= cols[block_col[n]][(i+block_shift[n])%z];
        end
      end
    endfunction

    function automatic word_t lane_mask();
      return (z >= 64) ? '1 : ((64'd1 << z) - 64'd1);
    endfunction
  endclass

  // Record of a syndrome whose last beat was accepted
  typedef struct {
    int unsigned seq;
    bit slot;
    longint accepted;
    int unsigned budget;
    word_t rows[ROWS];
  } syndrome_record_t;

  // Everything read from the case folder
  class case_data;
    string folder;
    string name;
    bit ok;

    text_file host;
    syndrome_item syndromes[$];
    correction_item expected[$];
    export_item exports[$];
    word_t hd[string];
    int pass_offset[string];
    longint decode_start[int unsigned];

    string cor_ready;
    string post_ready;
    int seed;
    longint max_cycles;
    bit check_bound;
    int median_max;
    bit exact_d0;
    bit export_exact;
    longint stall_first;
    longint stall_length;

    code_item codes[string];

    function new(input string case_folder);
      int slash;
      folder = case_folder;
      name   = folder;
      slash  = -1;
      for (int i = 0; i < folder.len(); i++)
        if (folder[i] == "/" && i < folder.len() - 1) slash = i;
      if (slash >= 0) name = folder.substr(slash + 1, folder.len() - 1);
      if (name.len() > 0 && name[name.len()-1] == "/") name = name.substr(0, name.len() - 2);
      ok = 1;
    endfunction

    function automatic text_file open(input string file, input bit required);
      text_file text;
      text = new({folder, "/", file});
      if (!text.found && required) begin
        fail($sformatf("missing case file %s", text.path));
        ok = 0;
      end
      return text;
    endfunction

    function automatic void read_settings();
      text_file text;
      bit have_seed;
      bit have_cycles;
      text = open("settings.txt", 1);
      cor_ready = "";
      post_ready = "always";
      check_bound = 0;
      median_max = 0;
      exact_d0 = 0;
      export_exact = 1;
      stall_first = 0;
      stall_length = 0;
      have_seed = 0;
      have_cycles = 0;
      foreach (text.lines[n]) begin
        if (text.lines[n].size() == 3 && text.lines[n][0] == "cor_stall") begin
          stall_first  = longint'(dec_value(text.lines[n][1]));
          stall_length = longint'(dec_value(text.lines[n][2]));
          continue;
        end
        if (text.lines[n].size() != 2) begin
          fail($sformatf("settings.txt: bad line %0d", n));
          continue;
        end
        case (text.lines[n][0])
          "cor_ready": cor_ready = text.lines[n][1];
          "post_ready": post_ready = text.lines[n][1];
          "seed": begin
            seed = dec_value(text.lines[n][1]);
            have_seed = 1;
          end
          "max_cycles": begin
            max_cycles  = longint'(dec_value(text.lines[n][1]));
            have_cycles = 1;
          end
          "check_bound": check_bound = dec_value(text.lines[n][1]) != 0;
          "median_max": median_max = dec_value(text.lines[n][1]);
          "exact_d0": exact_d0 = dec_value(text.lines[n][1]) != 0;
          "export_exact": export_exact = dec_value(text.lines[n][1]) != 0;
          default: fail($sformatf("settings.txt: unknown key %s", text.lines[n][0]));
        endcase
      end
      if (text.found && (!have_seed || !have_cycles || cor_ready == "")) begin
        fail("settings.txt needs cor_ready, seed and max_cycles");
        ok = 0;
      end
    endfunction

    function automatic void read_syndromes();
      text_file text;
      syndrome_item item;
      int batch;
      text  = open("syndromes.txt", 1);
      batch = 0;
      foreach (text.lines[n]) begin
        if (text.lines[n].size() == 1 && text.lines[n][0] == "batch") begin
          batch++;
          continue;
        end
        if (text.lines[n].size() != 5 + ROWS) begin
          fail($sformatf("syndromes.txt: line %0d has %0d fields", n, text.lines[n].size()));
          continue;
        end
        item = new();
        item.seq = int'(hex_value(text.lines[n][0]));
        item.slot = hex_value(text.lines[n][1]) != 0;
        item.gap = dec_value(text.lines[n][2]);
        item.beats = dec_value(text.lines[n][3]);
        item.change = dec_value(text.lines[n][4]);
        item.batch = batch;
        for (int r = 0; r < ROWS; r++) item.rows[r] = hex_value(text.lines[n][5+r]);
        syndromes.push_back(item);
      end
    endfunction

    function automatic void read_expected();
      text_file text;
      correction_item item;
      text = open("expected.txt", 1);
      foreach (text.lines[n]) begin
        if (text.lines[n].size() != 3 + COLS) begin
          fail($sformatf("expected.txt: line %0d has %0d fields", n, text.lines[n].size()));
          continue;
        end
        item = new();
        item.seq = int'(hex_value(text.lines[n][0]));
        item.status = hex_value(text.lines[n][1]);
        item.mask = hex_value(text.lines[n][2]);
        for (int c = 0; c < COLS; c++) item.cols[c] = hex_value(text.lines[n][3+c]);
        expected.push_back(item);
      end
    endfunction

    function automatic void read_exports();
      text_file   text;
      export_item item;
      text = open("export.txt", 1);
      foreach (text.lines[n]) begin
        if (text.lines[n].size() != 1 + EXPORT_BEATS) begin
          fail($sformatf("export.txt: line %0d has %0d fields", n, text.lines[n].size()));
          continue;
        end
        item = new();
        item.seq = int'(hex_value(text.lines[n][0]));
        for (int b = 0; b < EXPORT_BEATS; b++) item.beats[b] = hex_value(text.lines[n][1+b]);
        exports.push_back(item);
      end
    endfunction

    function automatic void read_trace();
      text_file text;
      string key;
      text = open("hd.txt", 1);
      foreach (text.lines[n]) begin
        if (text.lines[n].size() != 2 + COLS) begin
          fail($sformatf("hd.txt: line %0d has %0d fields", n, text.lines[n].size()));
          continue;
        end
        for (int c = 0; c < COLS; c++) begin
          key = hd_key(int'(hex_value(text.lines[n][0])), dec_value(text.lines[n][1]), c);
          if (!hd.exists(key)) hd[key] = hex_value(text.lines[n][2+c]);
        end
      end

      text = open("passes.txt", 1);
      foreach (text.lines[n]) begin
        if (text.lines[n].size() != 4) begin
          fail($sformatf("passes.txt: line %0d has %0d fields", n, text.lines[n].size()));
          continue;
        end
        key = pass_key(int'(hex_value(text.lines[n][0])), text.lines[n][1] == "VN",
                       dec_value(text.lines[n][2]));
        if (!pass_offset.exists(key)) pass_offset[key] = dec_value(text.lines[n][3]);
      end

      if (exact_d0) begin
        text = open("decodes.txt", 1);
        foreach (text.lines[n]) begin
          if (text.lines[n].size() != 2) begin
            fail($sformatf("decodes.txt: line %0d has %0d fields", n, text.lines[n].size()));
            continue;
          end
          decode_start[int'(hex_value(text.lines[n][0]))] = longint'(dec_value(text.lines[n][1]));
        end
      end
    endfunction

    function automatic code_item read_code(input string file);
      text_file text;
      code_item code;
      text = open(file, 0);
      if (!text.found) return null;
      code   = new();
      code.z = 0;
      foreach (text.lines[n]) begin
        if (text.lines[n].size() == 4 && text.lines[n][0] == "Z") begin
          code.z  = dec_value(text.lines[n][1]);
          code.mb = dec_value(text.lines[n][2]);
          code.nb = dec_value(text.lines[n][3]);
        end else if (text.lines[n].size() == 3) begin
          code.block_row.push_back(dec_value(text.lines[n][0]));
          code.block_col.push_back(dec_value(text.lines[n][1]));
          code.block_shift.push_back(dec_value(text.lines[n][2]));
        end else begin
          fail($sformatf("%s: bad line %0d", file, n));
        end
      end
      if (code.z < 1 || code.z > 64 || code.mb < 1 || code.mb > ROWS || code.nb < 1 || code.nb > COLS)
      begin
        fail($sformatf("%s: missing or illegal Z MB NB line", file));
        return null;
      end
      foreach (code.block_row[n]) begin
        if (code.block_row[n] >= code.mb || code.block_col[n] >= code.nb ||
            code.block_shift[n] >= code.z) begin
          fail($sformatf("%s: block %0d out of range", file, n));
          return null;
        end
      end
      return code;
    endfunction

    // The code a correction was decoded on, by bank and slot
    function automatic code_item code_for(input bit bank, input bit slot);
      string key;
      key = $sformatf("%0d_%0d", bank, slot);
      if (!codes.exists(key)) codes[key] = read_code($sformatf("code_%0d_%0d.txt", bank, slot));
      return codes[key];
    endfunction

    function automatic void read_all();
      host = open("host.txt", 1);
      read_settings();
      read_syndromes();
      read_expected();
      read_exports();
      read_trace();
    endfunction
  endclass

  function automatic string hd_key(input int unsigned seq, input int t, input int col);
    return $sformatf("%0h/%0d/%0d", seq, t, col);
  endfunction

  function automatic string pass_key(input int unsigned seq, input bit vn, input int t);
    return $sformatf("%0h/%s/%0d", seq, vn ? "VN" : "CN", t);
  endfunction

  // Shared between the testbench components, which advance them from their start values
  // verilator lint_off PROCASSINIT
  case_data tc;
  longint cycle = 0;
  longint traffic_start = -1;
  int starts = 0;
  syndrome_record_t syndrome_log[$];
  int unsigned corrections_received = 0;
  int unsigned exports_received = 0;
  bit host_done = 0;
  int reset_request = 0;
  bit export_line_received[int unsigned];
  bit export_skipped[int unsigned];

  // Resets asked for by the host, and the handshakes seen in the first cycle after the latest
  // reset (bit order of first_cycle_t)
  int resets = 0;
  longint first_cycle = -1;
  bit [FIRST_CYCLE_PORTS-1:0] first_cycle_moves = '0;
  // irq level the port checker compares at the next rising edge, asked for by the host
  bit irq_check_due = 0;
  bit irq_expected = 0;
  // verilator lint_on PROCASSINIT

  // Syndrome beats held back until a host write releases them, and the origin of the
  // load_window cycles (the response cycle of a write_release, 0 for the traffic start)
  // verilator lint_off PROCASSINIT
  int park_beat[int unsigned];
  bit parked = 0;
  bit release_armed = 0;
  longint release_origin = 0;
  // verilator lint_on PROCASSINIT

  // Packets that the readout controller keeps sending across a reset, by sequence number
  bit carry_packet[int unsigned];

  // A sequence number belongs to a batch of syndromes.txt that has been started
  function automatic bit seq_started(input int unsigned seq);
    foreach (tc.syndromes[n]) begin
      if (tc.syndromes[n].seq == seq) return tc.syndromes[n].batch < starts;
    end
    return 1;
  endfunction

  function automatic int unsigned corrections_due();
    int unsigned count = 0;
    foreach (tc.expected[n]) count += seq_started(tc.expected[n].seq);
    return count;
  endfunction

  function automatic int unsigned exports_due();
    int unsigned count = 0;
    foreach (tc.exports[n]) count += seq_started(tc.exports[n].seq);
    return count;
  endfunction

  // Without exact timing an export line is expected exactly when the status beat of its
  // correction has EXPORT_SKIPPED clear, which is known only once that beat has arrived
  function automatic bit exports_complete();
    int unsigned seq;
    if (tc.export_exact) return exports_received >= exports_due();
    foreach (tc.exports[n]) begin
      seq = tc.exports[n].seq;
      if (!seq_started(seq)) continue;
      if (export_line_received.exists(n)) continue;
      if (!export_skipped.exists(seq) || !export_skipped[seq]) return 0;
    end
    return 1;
  endfunction

  function automatic void check_exports();
    int unsigned seq;
    bit received;
    if (tc.export_exact) begin
      check(exports_received == tc.exports.size(), $sformatf(
            "%0d exports received, %0d expected", exports_received, tc.exports.size()));
      return;
    end
    foreach (tc.exports[n]) begin
      seq = tc.exports[n].seq;
      received = export_line_received.exists(n);
      if (!export_skipped.exists(seq)) begin
        fail($sformatf("export line %0d: no correction for seq %04h", n, seq));
      end else begin
        check(received != export_skipped[seq], $sformatf(
              "seq %04h: export %s, EXPORT_SKIPPED %0d",
              seq,
              received ? "sent" : "missing",
              export_skipped[seq]
              ));
      end
    end
  endfunction

endpackage
// verilator lint_on UNDRIVEN
// verilator lint_on UNUSEDSIGNAL
// verilator lint_on DECLFILENAME
