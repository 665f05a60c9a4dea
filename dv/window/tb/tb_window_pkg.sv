// Case data and shared state of the window front-end testbench
// The case classes live next to the state they fill, not in files of their own.
// verilator lint_off DECLFILENAME
// Class members read only from other modules are reported as unused.
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNDRIVEN
package tb_window_pkg;

  typedef tb_pkg::word_t word_t;

  localparam int unsigned SYN_BEATS = 12;
  localparam int unsigned COR_COLS = 24;
  localparam int unsigned FRAME_BLOCKS = 24;
  localparam int unsigned COMMIT_BEATS = FRAME_BLOCKS + 1;
  localparam int unsigned TYPES = 2;
  localparam int unsigned SEQ_MASK = 32'hFFFF;

  // Commit status TYPE and the decoder status SLOT
  localparam int unsigned ST_TYPE = 16;
  localparam int unsigned COR_SLOT = 16;

  // Events counted per epoch, which reset_when can wait for
  typedef enum int unsigned {
    EV_RND_BEATS,
    EV_SYN_BEATS,
    EV_WINDOWS,
    EV_COR_BEATS,
    EV_COMMIT_BEATS,
    EV_COMMITS,
    EVENTS
  } event_t;

  function automatic string key_of(input int epoch, input int kind, input int index);
    return $sformatf("%0d/%0d/%0d", epoch, kind, index);
  endfunction

  function automatic string count_key(input int epoch, input int kind);
    return $sformatf("%0d/%0d", epoch, kind);
  endfunction

  function automatic string type_name(input int kind);
    return kind == 0 ? "X" : "Z";
  endfunction

  // One round on s_rnd
  class round_item;
    int segment;
    int gap;
    logic [1:0] user;
    word_t beats[$];
  endclass

  // The decoder model's answer to one window packet. An answer tied to a host command (command
  // at least 0) starts plus cycles after that command's first response instead of at its delay.
  // An age of at least 0 is the cycle, counted from the packet's last beat, in which its first
  // beat must be accepted.
  class response_item;
    string fate;
    int delay;
    bit converged;
    int length;
    bit extra;
    int stall;
    int after_command;
    int after_plus;
    int age;
    word_t cols[COR_COLS];
  endclass

  // One correction the decoder model will send, with the cycle its packet ended (-1 for a
  // stray one) and the segment in which it was counted as stale. A cut correction ends without
  // tlast, and the decoder model is reset after its last beat.
  class answer_item;
    string name;
    longint due;
    longint ended;
    int counted;
    int stall;
    bit cut;
    int after_segment;
    int after_command;
    int after_plus;
    int age;
    word_t data[$];
    logic [16:0] user[$];
  endclass

  // A commit packet, with the cycles after its window's last syndrome beat in which its first
  // beat may be offered (offer_last < 0 when the case gives none)
  class commit_item;
    word_t status;
    word_t mask;
    int offer_first;
    int offer_last;
    word_t frames[FRAME_BLOCKS];
  endclass

  class syn_item;
    bit slot;
    word_t beats[SYN_BEATS];
  endclass

  // The reset that starts a segment and the point where it starts
  class segment_item;
    int cycles;
    bit complete;
    int flush_delay;
    int flush_command;
    int flush_plus;
    bit flush_extra;
    string point;
    int arguments[3];
    bit access;
    logic [11:0] write_addr;
    logic [31:0] write_data;
    logic [11:0] read_addr;
    logic [31:0] read_value;
    logic [31:0] read_mask;
  endclass

  // A window packet that has been sent, waiting for its commit
  typedef struct {
    int epoch;
    int kind;
    int index;
    int unsigned seq;
  } sent_window_t;

  class case_data;
    string folder;
    string name;
    bit ok;

    string host[int][$][$];
    round_item rounds[$];
    segment_item segments[$];
    syn_item windows[string];
    response_item responses[string];
    commit_item commits[string];
    int windows_expected[string];
    int commits_expected[string];

    int seed;
    longint max_cycles;
    int syn_ready;
    int commit_ready;
    int drain;
    int budget;
    string logical;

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

    function automatic tb_pkg::text_file open(input string file);
      tb_pkg::text_file text;
      text = new({folder, "/", file});
      if (!text.found) begin
        tb_pkg::fail($sformatf("missing case file %s", text.path));
        ok = 0;
      end
      return text;
    endfunction

    function automatic bit fields(input string file, input int n, input int have, input int want,
                                  input bit at_least = 0);
      if (at_least ? have >= want : have == want) return 1;
      tb_pkg::fail($sformatf("%s: line %0d has %0d fields", file, n + 1, have));
      ok = 0;
      return 0;
    endfunction

    function automatic int number(input string token);
      return tb_pkg::dec_value(token);
    endfunction

    function automatic void read_settings();
      tb_pkg::text_file text;
      bit have_seed;
      bit have_cycles;
      text = open("settings.txt");
      syn_ready = 100;
      commit_ready = 100;
      drain = 1000;
      budget = 1150;
      logical = "";
      have_seed = 0;
      have_cycles = 0;
      foreach (text.lines[n]) begin
        if (text.lines[n][0] == "logical") begin
          if (fields("settings.txt", n, text.lines[n].size(), 4)) begin
            logical = $sformatf(
                "%s experiments, %s logical failures of type %s",
                text.lines[n][1],
                text.lines[n][2],
                text.lines[n][3]
            );
          end
          continue;
        end
        if (!fields("settings.txt", n, text.lines[n].size(), 2)) continue;
        case (text.lines[n][0])
          "seed": begin
            seed = number(text.lines[n][1]);
            have_seed = 1;
          end
          "max_cycles": begin
            max_cycles  = longint'(number(text.lines[n][1]));
            have_cycles = 1;
          end
          "syn_ready": syn_ready = number(text.lines[n][1]);
          "commit_ready": commit_ready = number(text.lines[n][1]);
          "drain": drain = number(text.lines[n][1]);
          "budget": budget = number(text.lines[n][1]);
          default: begin
            tb_pkg::fail($sformatf("settings.txt: unknown key %s", text.lines[n][0]));
            ok = 0;
          end
        endcase
      end
      if (text.found && (!have_seed || !have_cycles)) begin
        tb_pkg::fail("settings.txt needs seed and max_cycles");
        ok = 0;
      end
    endfunction

    // <cycles> <complete> <flush_delay> <flush_command> <flush_plus> <flush_extra> <point>
    // <arguments>
    function automatic void read_segments();
      tb_pkg::text_file text;
      segment_item item;
      int want;
      text = open("segments.txt");
      foreach (text.lines[n]) begin
        if (!fields("segments.txt", n, text.lines[n].size(), 7, 1)) continue;
        item = new();
        item.cycles = number(text.lines[n][0]);
        item.complete = number(text.lines[n][1]) != 0;
        item.flush_delay = number(text.lines[n][2]);
        item.flush_command = number(text.lines[n][3]);
        item.flush_plus = number(text.lines[n][4]);
        item.flush_extra = number(text.lines[n][5]) != 0;
        item.point = text.lines[n][6];
        case (item.point)
          "none", "host_done": want = 0;
          "after": want = 1;
          "host": want = 2;
          "round": want = 2;
          "syn", "synplus", "cor", "commit": want = 3;
          default: begin
            tb_pkg::fail($sformatf("segments.txt: line %0d: unknown point %s", n + 1, item.point));
            ok   = 0;
            want = 0;
          end
        endcase
        if (!fields("segments.txt", n, text.lines[n].size(), 7 + want)) continue;
        foreach (item.arguments[a]) item.arguments[a] = a < want ? number(text.lines[n][7+a]) : 0;
        item.access = 0;
        segments.push_back(item);
      end
      if (segments.size() == 0 || segments[0].point != "none") begin
        tb_pkg::fail("segments.txt: the first segment must start at the power-on reset");
        ok = 0;
      end

      // <segment> <write address> <write data> <read address> <value> <mask>
      text = open("access.txt");
      foreach (text.lines[n]) begin
        if (!fields("access.txt", n, text.lines[n].size(), 6)) continue;
        if (number(text.lines[n][0]) >= segments.size()) begin
          tb_pkg::fail($sformatf("access.txt: line %0d names no segment", n + 1));
          ok = 0;
          continue;
        end
        item = segments[number(text.lines[n][0])];
        item.access = 1;
        item.write_addr = 12'(tb_pkg::hex_value(text.lines[n][1]));
        item.write_data = 32'(tb_pkg::hex_value(text.lines[n][2]));
        item.read_addr = 12'(tb_pkg::hex_value(text.lines[n][3]));
        item.read_value = 32'(tb_pkg::hex_value(text.lines[n][4]));
        item.read_mask = 32'(tb_pkg::hex_value(text.lines[n][5]));
      end
    endfunction

    // <segment> <command> <arguments>
    function automatic void read_host();
      tb_pkg::text_file text;
      string command[$];
      text = open("host.txt");
      foreach (text.lines[n]) begin
        if (!fields("host.txt", n, text.lines[n].size(), 2, 1)) continue;
        command = text.lines[n][1:$];
        host[number(text.lines[n][0])].push_back(command);
      end
    endfunction

    // <segment> <gap> <tuser> <beats> <beat0> ...
    function automatic void read_rounds();
      tb_pkg::text_file text;
      round_item item;
      int count;
      text = open("rounds.txt");
      foreach (text.lines[n]) begin
        if (!fields("rounds.txt", n, text.lines[n].size(), 4, 1)) continue;
        count = number(text.lines[n][3]);
        if (!fields("rounds.txt", n, text.lines[n].size(), 4 + count)) continue;
        item = new();
        item.segment = number(text.lines[n][0]);
        item.gap = number(text.lines[n][1]);
        item.user = 2'(tb_pkg::hex_value(text.lines[n][2]));
        for (int b = 0; b < count; b++) item.beats.push_back(tb_pkg::hex_value(text.lines[n][4+b]));
        if (count < 1) begin
          tb_pkg::fail($sformatf("rounds.txt: line %0d has no beat", n + 1));
          ok = 0;
        end
        rounds.push_back(item);
      end
    endfunction

    // <segment> <type> <index> <slot> <beat0> ... <beat11>
    function automatic void read_windows();
      tb_pkg::text_file text;
      syn_item item;
      int epoch;
      int kind;
      text = open("windows.txt");
      foreach (text.lines[n]) begin
        if (!fields("windows.txt", n, text.lines[n].size(), 4 + SYN_BEATS)) continue;
        item = new();
        epoch = number(text.lines[n][0]);
        kind = number(text.lines[n][1]) & 1;
        item.slot = number(text.lines[n][3]) != 0;
        for (int r = 0; r < SYN_BEATS; r++) item.beats[r] = tb_pkg::hex_value(text.lines[n][4+r]);
        windows[key_of(epoch, kind, number(text.lines[n][2]))] = item;
        windows_expected[count_key(epoch, kind)] += 1;
      end
    endfunction

    // <segment> <type> <index> <fate> <delay> <converged> <beats> <extra> <stall>
    // <after_command> <after_plus> <age> <col0> ... <col23>
    function automatic void read_responses();
      tb_pkg::text_file text;
      response_item item;
      text = open("responses.txt");
      foreach (text.lines[n]) begin
        if (!fields("responses.txt", n, text.lines[n].size(), 12 + COR_COLS)) continue;
        item = new();
        item.fate = text.lines[n][3];
        item.delay = number(text.lines[n][4]);
        item.converged = number(text.lines[n][5]) != 0;
        item.length = number(text.lines[n][6]);
        item.extra = number(text.lines[n][7]) != 0;
        item.stall = number(text.lines[n][8]);
        item.after_command = number(text.lines[n][9]);
        item.after_plus = number(text.lines[n][10]);
        item.age = number(text.lines[n][11]);
        for (int c = 0; c < COR_COLS; c++) item.cols[c] = tb_pkg::hex_value(text.lines[n][12+c]);
        if (item.length < 1 || item.delay < 1 || item.stall < 0 || item.after_plus < 0) begin
          tb_pkg::fail($sformatf(
                       "responses.txt: line %0d has length %0d delay %0d stall %0d plus %0d",
                       n + 1,
                       item.length,
                       item.delay,
                       item.stall,
                       item.after_plus
                       ));
          ok = 0;
        end
        responses[key_of(number(text.lines[n][0]), number(text.lines[n][1])&1,
                         number(text.lines[n][2]))] = item;
      end
    endfunction

    // <segment> <type> <index> <status> <mask> <offer_first> <offer_last> <frame0> ... <frame23>
    function automatic void read_commits();
      tb_pkg::text_file text;
      commit_item item;
      int epoch;
      int kind;
      text = open("commits.txt");
      foreach (text.lines[n]) begin
        if (!fields("commits.txt", n, text.lines[n].size(), 7 + FRAME_BLOCKS)) continue;
        item = new();
        epoch = number(text.lines[n][0]);
        kind = number(text.lines[n][1]) & 1;
        item.status = tb_pkg::hex_value(text.lines[n][3]);
        item.mask = tb_pkg::hex_value(text.lines[n][4]);
        item.offer_first = number(text.lines[n][5]);
        item.offer_last = number(text.lines[n][6]);
        for (int q = 0; q < FRAME_BLOCKS; q++)
        item.frames[q] = tb_pkg::hex_value(text.lines[n][7+q]);
        commits[key_of(epoch, kind, number(text.lines[n][2]))] = item;
        commits_expected[count_key(epoch, kind)] += 1;
      end
    endfunction

    function automatic void read_all();
      read_settings();
      read_segments();
      read_host();
      read_rounds();
      read_windows();
      read_responses();
      read_commits();
    endfunction

    function automatic int expected_windows(input int epoch, input int kind);
      return windows_expected.exists(count_key(epoch, kind)) ?
          windows_expected[count_key(epoch, kind)] : 0;
    endfunction

    function automatic int expected_commits(input int epoch, input int kind);
      return commits_expected.exists(count_key(epoch, kind)) ?
          commits_expected[count_key(epoch, kind)] : 0;
    endfunction

    function automatic int rounds_of(input int epoch);
      int count = 0;
      foreach (rounds[n]) count += int'(rounds[n].segment == epoch);
      return count;
    endfunction
  endclass

  // Shared between the testbench components, which advance them from their start values
  // verilator lint_off PROCASSINIT
  case_data tc;
  bit host_done = 0;
  int host_finished = -1;

  // The segment whose host script runs, the cycle each of its commands started, the command
  // running now (-1 between commands) and the cycle in which each command's first B or R
  // response became valid
  int host_segment = -1;
  longint host_started[int];
  int host_command = -1;
  longint host_response[int];

  // Progress of the current segment. A segment starts with every reset, the power-on reset
  // included, so the segment number is the number of resets made since power-on.
  longint events[EVENTS] = '{default: 0};
  int rounds_done = 0;
  int windows_seen[string];
  int commits_seen[string];
  sent_window_t in_flight[$];
  int unsigned window_seq[string];
  longint window_last[string];

  // Identity of every syndrome packet by the cycle of its last beat, for the decoder model
  string packet_at[longint];

  // Offers made in the coming cycle, for the reset points. The drivers set them just after the
  // falling edge and the reset control reads them before the reset is taken.
  int syn_beat = 0;
  bit syn_flushed = 0;
  int commit_beat = 0;
  int round_offer = -1;
  int round_beat_offer = -1;
  string answer_offer = "";
  int answer_beat_offer = -1;

  // Decoder model: answers not yet sent, and stale corrections of the segment
  int answers_waiting = 0;
  longint first_window_end = -1;
  int stale_corrections = 0;

  // Cycle in which the decoder's bank swap takes effect in the joined testbench
  longint decoder_swap = -1;

  longint stall_cycles = 0;
  longint corrections_checked = 0;
  longint max_correction_age = 0;
  // verilator lint_on PROCASSINIT

  function automatic int epoch();
    return tb_pkg::resets;
  endfunction

  function automatic void count_window(input int kind);
    windows_seen[count_key(epoch(), kind)] += 1;
  endfunction

  function automatic void count_commit(input int kind);
    commits_seen[count_key(epoch(), kind)] += 1;
  endfunction

  function automatic int seen_windows(input int at_epoch, input int kind);
    return windows_seen.exists(count_key(at_epoch, kind)) ?
        windows_seen[count_key(at_epoch, kind)] : 0;
  endfunction

  function automatic int seen_commits(input int at_epoch, input int kind);
    return commits_seen.exists(count_key(at_epoch, kind)) ?
        commits_seen[count_key(at_epoch, kind)] : 0;
  endfunction

  // Every round of the segment is in, every expected packet has been seen and the decoder
  // model holds nothing
  function automatic bit segment_done();
    if (rounds_done < tc.rounds_of(epoch())) return 0;
    if (answers_waiting != 0) return 0;
    for (int kind = 0; kind < TYPES; kind++) begin
      if (seen_windows(epoch(), kind) < tc.expected_windows(epoch(), kind)) return 0;
      if (seen_commits(epoch(), kind) < tc.expected_commits(epoch(), kind)) return 0;
    end
    return 1;
  endfunction

  // Closing check of a segment the case marks complete
  function automatic void check_segment(input int at_epoch);
    for (int kind = 0; kind < TYPES; kind++) begin
      tb_pkg::check(seen_windows(at_epoch, kind) == tc.expected_windows(at_epoch, kind), $sformatf(
                    "segment %0d: %0d %s windows sent, %0d expected",
                    at_epoch,
                    seen_windows(
                        at_epoch, kind
                    ),
                    type_name(
                        kind
                    ),
                    tc.expected_windows(
                        at_epoch, kind
                    )
                    ));
      tb_pkg::check(seen_commits(at_epoch, kind) == tc.expected_commits(at_epoch, kind), $sformatf(
                    "segment %0d: %0d %s commits received, %0d expected",
                    at_epoch,
                    seen_commits(
                        at_epoch, kind
                    ),
                    type_name(
                        kind
                    ),
                    tc.expected_commits(
                        at_epoch, kind
                    )
                    ));
    end
  endfunction

endpackage
// verilator lint_on UNDRIVEN
// verilator lint_on UNUSEDSIGNAL
// verilator lint_on DECLFILENAME
