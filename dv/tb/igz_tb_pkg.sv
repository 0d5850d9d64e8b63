// Case-file types and readers of the top-level testbench.
package igz_tb_pkg;

  localparam int unsigned USER_W = igz_pkg::COUNT_W + igz_pkg::BEAM_W;  // widest stream tuser

  // ==========================================================================
  // CASE CONTENTS
  // ==========================================================================
  typedef struct {
    int          ord;       // complete spectra sent before the access, -1 first
    bit          is_write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [31:0] mask;      // reads only
  } reg_op_t;

  // One input beat of either variant. A frame beat carries its MAC error in
  // bit 0 of user, and a spectrum beat has every keep bit set.
  typedef struct {
    int          idle;  // idle cycles ahead of the beat
    logic        last;
    logic [USER_W-1:0] user;  // beam above the counter at BEAMS > 1
    logic [7:0]  keep;
    logic [63:0] data;
  } beat_t;

  typedef struct {
    logic [63:0] beat0;
    logic [63:0] beat1;
  } record_t;

  typedef struct {
    int     ord;    // spectrum ordinal the bound counts from
    longint bound;  // cycles after the last beat of that spectrum
    int     beam;
  } trigger_t;

  // Trigger bound of the cluster behind one expected record
  typedef struct {
    bit     valid;  // clear for a storm record, which has no trigger
    int     tier;   // tier whose sample period sets the bound
    int     ord;    // input spectrum that ends the batch the bound counts from
    longint bound;  // cycles after the last beat of that spectrum
  } record_bound_t;

  typedef struct {
    int          beam;   // -1 for a global counter
    int          index;
    logic [31:0] value;
    logic [31:0] high;   // equal to value unless the line gives a range
  } counter_t;

  typedef struct {
    int     nchan;
    int     ndm_max;
    int     beams;         // optional, 1 when absent
    int     tiers;         // optional, 1 when absent
    logic [3:0] unchecked;  // optional, beams whose records and triggers are not given
    string  variant;
    longint period;
    longint drain;
    bit     sink_stall;
    longint stall_from;    // cycle of the input timeline at which the sink stops
    longint stall_cycles;
    longint max_cycles;    // optional, 0 when absent
    bit     restart;       // optional, source numbering restarts in the case
    int     reset_beat;    // optional, reset is applied before offering this beat
    int     reset_cycles;  // length of that reset, 0 for none
  } meta_t;

  // The plans of a case as the checks without a model take them: the most
  // tiers, the widest windows and the lowest position of each tier that any
  // of its plans has, so that a bound drawn from them is never too tight
  typedef struct {
    int     tiers;
    int     w;
    int     dmwin;
    int     decim;
    longint low[igz_pkg::TIERS_LIMIT];  // one-tier trial position of the tier's first trial
    bit     one_layout;  // every plan has the same DM0 in every tier
    longint dm0[igz_pkg::TIERS_LIMIT];  // DM0 of each tier, where one_layout
    longint period;   // input period, cycles
    longint timeout;  // FE_TIMEOUT, cycles
  } check_plan_t;

  typedef reg_op_t reg_op_q_t[$];
  typedef beat_t beat_q_t[$];
  typedef record_t record_q_t[$];
  typedef trigger_t trigger_q_t[$];
  typedef record_bound_t record_bound_q_t[$];
  typedef counter_t counter_q_t[$];

  // ==========================================================================
  // LINE READER
  // ==========================================================================
  // Returns 0 at the end of the file. Blank lines and lines starting with #
  // are skipped.
  function automatic bit next_line(int fd, output string line);
    string raw;
    while (!$feof(
        fd
    )) begin
      raw = "";
      if ($fgets(raw, fd) == 0) return 0;
      while (raw.len() > 0 && (raw[raw.len()-1] == "\n" || raw[raw.len()-1] == 8'd13 ||
                               raw[raw.len()-1] == " "))
      raw = raw.substr(0, raw.len() - 2);
      if (raw.len() == 0 || raw[0] == "#") continue;
      line = raw;
      return 1;
    end
    return 0;
  endfunction

  function automatic int open_case_file(string dir, string name);
    int fd;
    fd = $fopen({dir, "/", name}, "r");
    if (fd == 0) $fatal(1, "case file %s/%s cannot be opened", dir, name);
    return fd;
  endfunction

  // Whitespace-separated fields of a line
  function automatic void split(string line, ref string fields[$]);
    int first;
    fields.delete();
    first = -1;
    for (int i = 0; i <= line.len(); i++) begin
      if (i == line.len() || line[i] == " " || line[i] == "\t") begin
        if (first >= 0) fields.push_back(line.substr(first, i - 1));
        first = -1;
      end else if (first < 0) begin
        first = i;
      end
    end
  endfunction

  function automatic bit parse_hex(string text, output logic [63:0] value);
    value = 0;
    if (text.len() == 0 || text.len() > 16) return 0;
    for (int i = 0; i < text.len(); i++) begin
      if (!((text[i] >= "0" && text[i] <= "9") || (text[i] >= "a" && text[i] <= "f") ||
            (text[i] >= "A" && text[i] <= "F")))
        return 0;
    end
    return $sscanf(text, "%h", value) == 1;
  endfunction

  function automatic bit parse_dec(string text, output longint value);
    int first;
    value = 0;
    first = (text.len() > 0 && text[0] == "-") ? 1 : 0;
    if (text.len() <= first) return 0;
    for (int i = first; i < text.len(); i++) if (text[i] < "0" || text[i] > "9") return 0;
    return $sscanf(text, "%d", value) == 1;
  endfunction

  // ==========================================================================
  // READERS
  // ==========================================================================
  // A comma list of beams, or - for none
  function automatic bit parse_beam_list(string text, output logic [3:0] beams);
    beams = '0;
    if (text == "-") return 1;
    for (int i = 0; i < text.len(); i++) begin
      if (i % 2 == 1) begin
        if (text[i] != ",") return 0;
      end else if (text[i] >= "0" && text[i] < "0" + igz_pkg::BEAMS_LIMIT) begin
        beams[text[i]-"0"] = 1'b1;
      end else begin
        return 0;
      end
    end
    return text.len() % 2 == 1;
  endfunction

  function automatic void read_meta(string dir, output meta_t meta);
    int fd;
    string line;
    string fields[$];
    longint number;
    bit seen_nchan;
    bit seen_ndm;
    bit seen_drain;
    bit seen_stall;
    meta = '{default: 0, variant: ""};
    meta.beams = 1;
    meta.tiers = 1;
    fd   = open_case_file(dir, "meta.txt");
    while (next_line(
        fd, line
    )) begin
      split(line, fields);
      if (fields.size() != 2) $fatal(1, "meta.txt: cannot parse '%s'", line);
      if (fields[0] == "variant") begin
        meta.variant = fields[1];
        continue;
      end
      if (fields[0] == "unchecked_beams") begin
        if (!parse_beam_list(fields[1], meta.unchecked))
          $fatal(1, "meta.txt: cannot parse '%s'", line);
        continue;
      end
      number = 0;
      if (fields[0] inside {"nchan", "ndm_max", "beams", "tiers", "period", "drain", "sink_stall", "stall_from",
                            "stall_cycles", "max_cycles", "restart", "reset_beat",
                            "reset_cycles"} &&
          !parse_dec(
              fields[1], number
          ))
        $fatal(1, "meta.txt: cannot parse '%s'", line);
      case (fields[0])
        "nchan": begin
          meta.nchan = int'(number);
          seen_nchan = 1;
        end
        "ndm_max": begin
          meta.ndm_max = int'(number);
          seen_ndm = 1;
        end
        "beams": meta.beams = int'(number);
        "tiers": meta.tiers = int'(number);
        "period": meta.period = number;
        "drain": begin
          meta.drain = number;
          seen_drain = 1;
        end
        "sink_stall": begin
          meta.sink_stall = (number != 0);
          seen_stall = 1;
        end
        "stall_from": meta.stall_from = number;
        "stall_cycles": meta.stall_cycles = number;
        "max_cycles": meta.max_cycles = number;
        "restart": meta.restart = (number != 0);
        "reset_beat": meta.reset_beat = int'(number);
        "reset_cycles": meta.reset_cycles = int'(number);
        default: ;
      endcase
    end
    $fclose(fd);
    if (!(seen_nchan && seen_ndm && seen_drain && seen_stall) || meta.variant == "")
      $fatal(1, "meta.txt: nchan, ndm_max, variant, drain and sink_stall are required");
  endfunction

  function automatic void read_regs(string dir, ref reg_op_q_t ops);
    int fd;
    string line;
    string fields[$];
    reg_op_t item;
    longint ord;
    logic [63:0] addr;
    logic [63:0] data;
    logic [63:0] mask;
    bit ok;
    fd = open_case_file(dir, "regs.txt");
    while (next_line(
        fd, line
    )) begin
      split(line, fields);
      ok = 0;
      if (fields.size() >= 4) begin
        ok = parse_dec(fields[0], ord) && parse_hex(fields[2], addr) &&
            parse_hex(fields[3], data) && ord >= -1 && addr < 4096 && data < 64'h1_0000_0000;
        if (fields[1] == "W" && fields.size() == 4) begin
          item = '{int'(ord), 1'b1, addr[11:0], data[31:0], 32'h0};
        end else if (fields[1] == "R" && fields.size() == 5 && parse_hex(
                fields[4], mask
            ) && mask < 64'h1_0000_0000) begin
          item = '{int'(ord), 1'b0, addr[11:0], data[31:0], mask[31:0]};
        end else begin
          ok = 0;
        end
      end
      if (!ok) $fatal(1, "regs.txt: cannot parse '%s'", line);
      ops.push_back(item);
    end
    $fclose(fd);
  endfunction

  // TUSER is the counter, with the beam above it at BEAMS > 1
  function automatic void read_input(string dir, input int user_w, ref beat_q_t beats);
    int fd;
    string line;
    string fields[$];
    longint idle;
    logic [63:0] last;
    logic [63:0] user;
    logic [63:0] data;
    fd = open_case_file(dir, "input.txt");
    while (next_line(
        fd, line
    )) begin
      split(line, fields);
      if (fields.size() != 4 || !parse_dec(
              fields[0], idle
          ) || idle < 0 || !parse_hex(
              fields[1], last
          ) || last > 1 || !parse_hex(
              fields[2], user
          ) || user >= (64'h1 << user_w) || !parse_hex(
              fields[3], data
          ))
        $fatal(1, "input.txt: cannot parse '%s'", line);
      beats.push_back('{int'(idle), last[0], user[USER_W-1:0], 8'hFF, data});
    end
    $fclose(fd);
  endfunction

  // frames.txt: IDLE TLAST TUSER TKEEP TDATA
  function automatic void read_frames(string dir, ref beat_q_t beats);
    int fd;
    string line;
    string fields[$];
    longint idle;
    logic [63:0] last;
    logic [63:0] user;
    logic [63:0] keep;
    logic [63:0] data;
    fd = open_case_file(dir, "frames.txt");
    while (next_line(
        fd, line
    )) begin
      split(line, fields);
      if (fields.size() != 5 || !parse_dec(
              fields[0], idle
          ) || idle < 0 || !parse_hex(
              fields[1], last
          ) || last > 1 || !parse_hex(
              fields[2], user
          ) || user > 1 || !parse_hex(
              fields[3], keep
          ) || keep > 8'hFF || !parse_hex(
              fields[4], data
          ))
        $fatal(1, "frames.txt: cannot parse '%s'", line);
      beats.push_back('{int'(idle), last[0], user[USER_W-1:0], keep[7:0], data});
    end
    $fclose(fd);
  endfunction

  // Sequence number of the frame that starts at beats[first], taken only from
  // a frame that is long enough, has no MAC error and carries IPv4 and the
  // payload magic. Bytes 52 to 57 hold its low 48 bits, most significant first,
  // and byte 47 the beam id.
  function automatic bit frame_sequence(ref beat_q_t beats, input int first,
                                        output logic [47:0] count, output int beam);
    byte unsigned frame[$];
    int index;
    count = 0;
    beam  = 0;
    index = first;
    while (index < beats.size()) begin
      for (int lane = 0; lane < 8; lane++) frame.push_back(beats[index].data[8*lane+:8]);
      if (beats[index].last) break;
      index++;
    end
    if (index >= beats.size() || frame.size() < 58 || beats[index].user[0]) return 0;
    if ({frame[12], frame[13]} != 16'h0800 || {frame[42], frame[43], frame[44], frame[45]} !=
        32'h4947_5A50)
      return 0;
    for (int i = 52; i < 58; i++) count = {count[39:0], frame[i]};
    beam = int'(frame[47]);
    return 1;
  endfunction

  function automatic void read_records(string dir, ref record_q_t records);
    int fd;
    string line;
    string fields[$];
    logic [63:0] beat0;
    logic [63:0] beat1;
    fd = open_case_file(dir, "records.txt");
    while (next_line(
        fd, line
    )) begin
      split(line, fields);
      if (fields.size() != 2 || !parse_hex(fields[0], beat0) || !parse_hex(fields[1], beat1))
        $fatal(1, "records.txt: cannot parse '%s'", line);
      records.push_back('{beat0, beat1});
    end
    $fclose(fd);
  endfunction

  function automatic void read_triggers(string dir, ref trigger_q_t triggers);
    int fd;
    string line;
    string fields[$];
    longint ord;
    longint bound;
    longint beam;
    fd = open_case_file(dir, "triggers.txt");
    while (next_line(
        fd, line
    )) begin
      split(line, fields);
      if (fields.size() == 2) fields.push_back("0");
      if (fields.size() != 3 || !parse_dec(
              fields[2], beam
          ) || beam < 0 || beam >= igz_pkg::BEAMS_LIMIT || !parse_dec(
              fields[0], ord
          ) || ord < 0 || !parse_dec(
              fields[1], bound
          ) || bound < 0)
        $fatal(1, "triggers.txt: cannot parse '%s'", line);
      triggers.push_back('{int'(ord), bound, int'(beam)});
    end
    $fclose(fd);
  endfunction

  // TIER ORD BOUND per line of records.txt, or - for a storm record. Returns
  // 0 where the case has no such file.
  function automatic bit read_record_bounds(string dir, ref record_bound_q_t bounds);
    int fd;
    string line;
    string fields[$];
    longint tier;
    longint ord;
    longint bound;
    fd = $fopen({dir, "/record_bounds.txt"}, "r");
    if (fd == 0) return 0;
    while (next_line(
        fd, line
    )) begin
      split(line, fields);
      if (fields.size() == 1 && fields[0] == "-") begin
        bounds.push_back('{valid: 0, tier: 0, ord: 0, bound: 0});
        continue;
      end
      if (fields.size() != 3 || !parse_dec(fields[0], tier) || tier < 0 ||
          tier >= igz_pkg::TIERS_LIMIT || !parse_dec(fields[1], ord) || ord < 0 ||
          !parse_dec(fields[2], bound) || bound < 0)
        $fatal(1, "record_bounds.txt: cannot parse '%s'", line);
      bounds.push_back('{valid: 1, tier: int'(tier), ord: int'(ord), bound: bound});
    end
    $fclose(fd);
    return 1;
  endfunction

  // INDEX VALUE, or INDEX LOW HIGH where the model bounds a count that
  // depends on timing it does not follow
  function automatic void read_counters(string dir, ref counter_q_t counters);
    int fd;
    string line;
    string fields[$];
    longint index;
    logic [63:0] value;
    logic [63:0] high;
    fd = open_case_file(dir, "counters.txt");
    while (next_line(
        fd, line
    )) begin
      split(line, fields);
      if (fields.size() == 2) fields.push_back(fields[1]);
      if (fields.size() != 3 || !parse_dec(
              fields[0], index
          ) || index < 0 || index > 63 || !parse_hex(
              fields[1], value
          ) || !parse_hex(
              fields[2], high
          ) || high >= 64'h1_0000_0000 || value > high)
        $fatal(1, "counters.txt: cannot parse '%s'", line);
      counters.push_back('{-1, int'(index), value[31:0], high[31:0]});
    end
    $fclose(fd);
  endfunction

  // BEAM INDEX VALUE, or BEAM INDEX LOW HIGH, for the counters of one beam.
  // Only four-beam cases have the file.
  function automatic void read_beam_counters(string dir, ref counter_q_t counters);
    int fd;
    string line;
    string fields[$];
    longint beam;
    longint index;
    logic [63:0] value;
    logic [63:0] high;
    fd = $fopen({dir, "/beam_counters.txt"}, "r");
    if (fd == 0) return;
    while (next_line(
        fd, line
    )) begin
      split(line, fields);
      if (fields.size() == 3) fields.push_back(fields[2]);
      if (fields.size() != 4 || !parse_dec(
              fields[0], beam
          ) || beam < 0 || beam >= igz_pkg::BEAMS_LIMIT || !parse_dec(
              fields[1], index
          ) || index < 0 || index > 31 || !parse_hex(
              fields[2], value
          ) || !parse_hex(
              fields[3], high
          ) || high >= 64'h1_0000_0000 || value > high)
        $fatal(1, "beam_counters.txt: cannot parse '%s'", line);
      counters.push_back('{int'(beam), int'(index), value[31:0], high[31:0]});
    end
    $fclose(fd);
  endfunction

endpackage
