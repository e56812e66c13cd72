// Case file readers shared by the top-level benches

package sx_tb_case_pkg;
  import sx_tb_pkg::*;

  typedef logic [LLR_BUS_W-1:0] case_beat_t;
  typedef logic [RES_W-1:0] case_result_t;

  function automatic int open_case_file(string dir, string name, bit required);
    int fd;
    fd = $fopen({dir, "/", name}, "r");
    if (fd == 0 && required) note_error($sformatf("cannot open %s/%s", dir, name));
    return fd;
  endfunction

  function automatic bit skip_line(string line);
    if (line.len() == 0) return 1;
    if (line[0] == "#" || line[0] == "\n" || line[0] == "\r") return 1;
    return 0;
  endfunction

  function automatic string trim(string line);
    int last;
    last = line.len() - 1;
    while (last >= 0 && (line[last] == "\n" || line[last] == "\r" || line[last] == " ")) last--;
    return line.substr(0, last);
  endfunction

  // Register writes of config.txt
  function automatic void read_config(string dir, ref logic [11:0] addrs[$],
                                      ref logic [31:0] values[$]);
    int fd;
    int number;
    string line;
    addrs.delete();
    values.delete();
    fd = open_case_file(dir, "config.txt", 1);
    number = 0;
    forever begin
      logic [31:0] addr;
      logic [31:0] data;
      if (fd == 0 || $fgets(line, fd) == 0) break;
      number++;
      if (skip_line(line)) continue;
      if ($sscanf(line, "%h %h", addr, data) != 2) begin
        note_error($sformatf("config.txt line %0d not parsed: %s", number, trim(line)));
        continue;
      end
      addrs.push_back(addr[11:0]);
      values.push_back(data);
    end
    if (fd != 0) $fclose(fd);
  endfunction

  // Descriptor words of jobs.txt
  function automatic void read_jobs(string dir, ref logic [31:0] word0[$],
                                    ref logic [31:0] word1[$], ref logic [31:0] word2[$],
                                    ref logic [31:0] word3[$]);
    int fd;
    int number;
    string line;
    word0.delete();
    word1.delete();
    word2.delete();
    word3.delete();
    fd = open_case_file(dir, "jobs.txt", 1);
    number = 0;
    forever begin
      logic [31:0] word[4];
      if (fd == 0 || $fgets(line, fd) == 0) break;
      number++;
      if (skip_line(line)) continue;
      if ($sscanf(line, "%h %h %h %h", word[0], word[1], word[2], word[3]) != 4) begin
        note_error($sformatf("jobs.txt line %0d not parsed: %s", number, trim(line)));
        continue;
      end
      word0.push_back(word[0]);
      word1.push_back(word[1]);
      word2.push_back(word[2]);
      word3.push_back(word[3]);
    end
    if (fd != 0) $fclose(fd);
  endfunction

  // Soft-buffer faults of faults.txt, which a case may leave out
  function automatic void read_faults(string dir, ref string kinds[$], ref logic [39:0] addrs[$]);
    int fd;
    int number;
    string line;
    kinds.delete();
    addrs.delete();
    fd = open_case_file(dir, "faults.txt", 0);
    number = 0;
    forever begin
      string kind;
      string what;
      logic [39:0] addr;
      if (fd == 0 || $fgets(line, fd) == 0) break;
      number++;
      if (skip_line(line)) continue;
      if ($sscanf(
              line, "%s %h %s", kind, addr, what
          ) != 3 || what != "slverr" || (kind != "read" && kind != "write")) begin
        note_error($sformatf("faults.txt line %0d not parsed: %s", number, trim(line)));
        continue;
      end
      kinds.push_back(kind);
      addrs.push_back(addr);
    end
    if (fd != 0) $fclose(fd);
  endfunction

  // Packets of a beat file: each line is LAST HEX with DIGITS hex digits
  function automatic void read_beats(string dir, string name, int digits, ref case_beat_t data[$],
                                     ref bit last_flags[$], ref int first[$], ref int beats[$]);
    int fd;
    int number;
    int start;
    string line;
    data.delete();
    last_flags.delete();
    first.delete();
    beats.delete();
    fd = open_case_file(dir, name, 1);
    if (fd == 0) return;
    number = 0;
    start  = 0;
    forever begin
      int last;
      int fields;
      int digits_read;
      string hex;
      case_beat_t value;
      if ($fgets(line, fd) == 0) break;
      number++;
      if (skip_line(line)) continue;
      fields = $sscanf(line, "%d %s", last, hex);
      digits_read = $sscanf(hex, "%h", value);
      if (fields != 2 || hex.len() != digits || last > 1 || digits_read != 1) begin
        note_error($sformatf("%s line %0d not parsed: %s", name, number, trim(line)));
        continue;
      end
      data.push_back(value);
      last_flags.push_back(last[0]);
      if (last[0]) begin
        first.push_back(start);
        beats.push_back(data.size() - start);
        start = data.size();
      end
    end
    $fclose(fd);
    if (data.size() != start) note_error($sformatf("%s ends inside a packet", name));
  endfunction

  // Job lines of meta.txt: JOB KEY VALUE, and JOB cb R circulants COUNT
  function automatic void read_meta(string dir, ref string points[int], ref bit intake[int],
                                    ref int circulants[int], ref int iterations[int],
                                    ref int cb_circulants[longint]);
    int fd;
    string line;
    points.delete();
    intake.delete();
    circulants.delete();
    iterations.delete();
    cb_circulants.delete();
    fd = open_case_file(dir, "meta.txt", 0);
    forever begin
      string word;
      string key;
      string name;
      string what;
      int job;
      int count;
      int r;
      if (fd == 0 || $fgets(line, fd) == 0) break;
      if ($sscanf(line, "%s %d %s %s", word, job, key, name) != 4 || word != "job") continue;
      if (key == "point") points[job] = name;
      if (key == "intake") intake[job] = 1;
      if (key == "circulants" && $sscanf(name, "%d", count) == 1) circulants[job] = count;
      if (key == "iterations" && $sscanf(name, "%d", count) == 1) iterations[job] = count;
      if (key == "cb" && $sscanf(
              line, "%s %d %s %d %s %d", word, job, key, r, what, count
          ) == 6 && what == "circulants")
        cb_circulants[longint'(job)*1024+r] = count;
    end
    if (fd != 0) $fclose(fd);
  endfunction

  // Pair lines of meta.txt: JOB pair NAME
  function automatic void read_meta_pairs(string dir, ref string pairs[int]);
    int fd;
    string line;
    pairs.delete();
    fd = open_case_file(dir, "meta.txt", 0);
    forever begin
      string word;
      string key;
      string name;
      int job;
      if (fd == 0 || $fgets(line, fd) == 0) break;
      if ($sscanf(line, "%s %d %s %s", word, job, key, name) != 4 || word != "job") continue;
      if (key == "pair") pairs[job] = name;
    end
    if (fd != 0) $fclose(fd);
  endfunction

  // Bits of result beat BEAT of BEATS that the model fixes. The header's
  // handle and epoch and the trailer's epoch come from the run.
  function automatic case_result_t result_mask(int beat, int beats);
    case_result_t mask;
    mask = '1;
    if (beat == 0) begin
      mask[12:8]  = '0;
      mask[23:16] = '0;
    end
    if (beat == beats - 1) mask[231:224] = '0;
    return mask;
  endfunction

  // Status words of a job against the trailer of its result, empty when they
  // agree. The table may hold a write error that arrived after the trailer.
  function automatic string status_mismatch(logic [31:0] word[8], case_result_t trailer, int epoch,
                                            logic [31:0] desc3);
    if (word[0][7:4] != trailer[7:4] || (word[0][20:16] & trailer[12:8]) != trailer[12:8]
        || word[1][15:0] != desc3[31:16] || word[1][23:16] != desc3[7:0]
        || word[7][0] != trailer[16] || word[7][15:8] != trailer[47:40])
      return $sformatf(
          "0x%h 0x%h 0x%h disagrees with trailer %h", word[0], word[1], word[7], trailer
      );
    if (trailer[1:0] == 2'(OUTCOME_DECODED)
        && (word[0][15:8] != 8'(epoch) || word[0][31:24] != trailer[39:32]
            || word[1][29:24] != trailer[53:48]
            || {word[6], word[5], word[4], word[3], word[2]} != trailer[223:64]))
      return "disagrees with its result";
    return "";
  endfunction

  // HARQ slot of a soft-buffer address under the SB_BASE and SB_LAYOUT writes
  // of config.txt, with the strides raised and lowered as the registers do
  function automatic int slot_of_address(logic [39:0] address, logic [11:0] addrs[$],
                                         logic [31:0] values[$]);
    logic [39:0] base;
    int cb_shift;
    int half_shift;
    int slot_shift;
    base = '0;
    cb_shift = 16;
    half_shift = 24;
    slot_shift = 25;
    foreach (addrs[i]) begin
      if (addrs[i] == REG_SB_BASE_LO) base[31:10] = values[i][31:10];
      if (addrs[i] == REG_SB_BASE_HI) base[39:32] = values[i][7:0];
      if (addrs[i] == REG_SB_LAYOUT) begin
        cb_shift   = int'(values[i][4:0]);
        half_shift = int'(values[i][12:8]);
        slot_shift = int'(values[i][20:16]);
      end
    end
    if (cb_shift < 15) cb_shift = 15;
    if (cb_shift > 22) cb_shift = 22;
    if (half_shift < cb_shift + 8) half_shift = cb_shift + 8;
    if (slot_shift < half_shift + 1) slot_shift = half_shift + 1;
    return int'((address - base) >> slot_shift);
  endfunction

endpackage
