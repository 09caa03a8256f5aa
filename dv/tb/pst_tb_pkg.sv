// Top-level testbench classes: case files, memory image and scoreboard
package pst_tb_pkg;

  // Register map
  localparam logic [7:0] REG_ID = 8'h00;
  localparam logic [7:0] REG_CONFIG = 8'h04;
  localparam logic [7:0] REG_REF_BASE_LO = 8'h10;
  localparam logic [7:0] REG_REF_BASE_HI = 8'h14;
  localparam logic [7:0] REG_SEARCH_BASE_LO = 8'h18;
  localparam logic [7:0] REG_SEARCH_BASE_HI = 8'h1C;
  localparam logic [7:0] REG_OUT_BASE_LO = 8'h20;
  localparam logic [7:0] REG_OUT_BASE_HI = 8'h24;
  localparam logic [7:0] REG_PITCH = 8'h28;
  localparam logic [7:0] REG_LINES = 8'h2C;
  localparam logic [7:0] REG_SAMPLES = 8'h30;
  localparam logic [7:0] REG_THRESHOLD = 8'h34;
  localparam logic [7:0] REG_TAG = 8'h38;
  localparam logic [7:0] REG_PUSH = 8'h40;
  localparam logic [7:0] REG_COMPLETION = 8'h44;
  localparam logic [7:0] REG_LEVELS = 8'h48;
  localparam logic [7:0] REG_STATUS = 8'h4C;
  localparam logic [7:0] REG_RECORDS = 8'h50;
  localparam logic [7:0] REG_IRQ_STATUS = 8'h54;
  localparam logic [7:0] REG_IRQ_ENABLE = 8'h58;

  localparam logic [31:0] ID_VALUE = 32'h5053_0100;
  localparam logic [31:0] CONFIG_VALUE = 32'h0518_1F07;

  localparam int IRQ_COMPLETION = 0;
  localparam int IRQ_ABORTED = 1;
  localparam int IRQ_REFUSED = 2;

  localparam int STATUS_DONE = 0;
  localparam int STATUS_READ_ERROR = 1;
  localparam int STATUS_WRITE_ERROR = 2;
  localparam int STATUS_REFUSED = 3;
  localparam int STATUS_ABANDONED = 4;

  localparam int QUEUE_DEPTH = 8;
  localparam int BLOCK_BYTES = 256;
  localparam int BLOCK_RECORDS = 32;
  localparam int BEAT_BYTES = 16;
  localparam int LINE_BEATS_MAX = 256;

  // An aborting job may still raise one address valid that was decided before the abort reached
  // the channel, so the owner of a new burst is looked up with this many cycles of grace.
  localparam int ABORT_GRACE_CYCLES = 6;

  // Clock cycles since time zero, advanced by tb_top
  longint unsigned tb_cycle;

  function automatic void tb_fail(string message);
    $display("[%0d] FAIL %s", tb_cycle, message);
    $fatal(1, "testbench check failed");
  endfunction

  function automatic void tb_info(string message);
    $display("[%0d] %s", tb_cycle, message);
  endfunction

  // Blank and comment lines
  function automatic bit is_comment(string line);
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == "#") return 1;
      if (line[i] != " " && line[i] != "\t" && line[i] != "\n" && line[i] != 8'd13) return 0;
    end
    return 1;
  endfunction

  class pst_tb_config;
    int seed = 1;
    int read_latency = 20;
    int stall_percent = 0;
    bit interleave = 1;
    int write_latency = 10;
    bit rerr_enable;
    longint unsigned rerr_addr;
    bit werr_enable;
    longint unsigned werr_addr;

    // Every injected error, in file order. A resp or rest line applies to the error above it.
    longint unsigned rerr_addrs[$];
    logic [1:0] rerr_resps[$];
    bit rerr_rests[$];
    longint unsigned werr_addrs[$];
    logic [1:0] werr_resps[$];
    bit bid_random;
    int ref_read_latency = -1;
    int search_read_latency = -1;
    int long_stall_cycles;
    int long_stall_period;
    int long_stall_channels;
    int write_hold_cycles;
    int read_hold_cycles;
    int read_hold_burst;
    bit staging_sweep;
    bit push_at_start_room;
    bit pop_post_sweep;
    bit arready_low_at_rerr;
    bit reset_write_first;
    bit awready_low_at_werr;
    bit rerr_werr_same_cycle;
    bit awready_low_at_rerr;
    bit reset_enable;
    longint unsigned reset_at_cycle;
    int reset_cycles = 5;
    int clocked_start;
    longint unsigned timeout_cycles;
    bit irq_check;
    bit pop_at_end;
    bit random_init;
    bit irq_sweep;
    bit push_at_start;
    bit werr_after_rerr;
    bit rerr_after_werr;
    bit pop_spam;
    bit status_poll;
    bit w1c_spam;

    function void load(string path);
      int fd;
      string line;
      string key;
      longint value;

      fd = $fopen(path, "r");
      if (fd == 0) begin
        tb_info($sformatf("no %s, every key at its default", path));
        return;
      end

      while ($fgets(
          line, fd
      )) begin
        if (is_comment(line)) continue;
        if ($sscanf(line, "%s %d", key, value) != 2)
          tb_fail($sformatf("tb.cfg: bad line '%s'", line));
        case (key)
          "seed": seed = int'(value);
          "read_latency": read_latency = int'(value);
          "stall_percent": stall_percent = int'(value);
          "interleave": interleave = value != 0;
          "write_latency": write_latency = int'(value);
          "rerr_addr": begin
            if (!rerr_enable) rerr_addr = value;
            rerr_enable = 1;
            rerr_addrs.push_back(value);
            rerr_resps.push_back(2'b10);
            rerr_rests.push_back(0);
          end
          "rerr_resp": begin
            if (rerr_resps.size() == 0 || value < 1 || value > 3)
              tb_fail($sformatf("tb.cfg: rerr_resp %0d without a read error or not 1 to 3", value));
            rerr_resps[$] = 2'(value);
          end
          "rerr_rest": begin
            if (rerr_rests.size() == 0) tb_fail("tb.cfg: rerr_rest without a read error");
            rerr_rests[$] = value != 0;
          end
          "werr_addr": begin
            if (!werr_enable) werr_addr = value;
            werr_enable = 1;
            werr_addrs.push_back(value);
            werr_resps.push_back(2'b10);
          end
          "werr_resp": begin
            if (werr_resps.size() == 0 || value < 1 || value > 3)
              tb_fail($sformatf("tb.cfg: werr_resp %0d without a write error or not 1 to 3", value));
            werr_resps[$] = 2'(value);
          end
          "bid_random": bid_random = value != 0;
          "ref_read_latency": ref_read_latency = int'(value);
          "search_read_latency": search_read_latency = int'(value);
          "long_stall_cycles": long_stall_cycles = int'(value);
          "long_stall_period": long_stall_period = int'(value);
          "long_stall_channels": long_stall_channels = int'(value);
          "write_hold_cycles": write_hold_cycles = int'(value);
          "read_hold_cycles": read_hold_cycles = int'(value);
          "read_hold_burst": read_hold_burst = int'(value);
          "staging_sweep": staging_sweep = value != 0;
          "push_at_start_room": push_at_start_room = value != 0;
          "pop_post_sweep": pop_post_sweep = value != 0;
          "arready_low_at_rerr": arready_low_at_rerr = value != 0;
          "reset_write_first": reset_write_first = value != 0;
          "awready_low_at_werr": awready_low_at_werr = value != 0;
          "rerr_werr_same_cycle": rerr_werr_same_cycle = value != 0;
          "awready_low_at_rerr": awready_low_at_rerr = value != 0;
          "reset_at_cycle": begin
            reset_enable   = 1;
            reset_at_cycle = value;
          end
          "reset_cycles": reset_cycles = int'(value);
          "clocked_start": clocked_start = int'(value);
          "timeout_cycles": timeout_cycles = value;
          "irq_check": irq_check = value != 0;
          "pop_at_end": pop_at_end = value != 0;
          "random_init": random_init = value != 0;
          "irq_sweep": irq_sweep = value != 0;
          "push_at_start": push_at_start = value != 0;
          "werr_after_rerr": werr_after_rerr = value != 0;
          "rerr_after_werr": rerr_after_werr = value != 0;
          "pop_spam": pop_spam = value != 0;
          "status_poll": status_poll = value != 0;
          "w1c_spam": w1c_spam = value != 0;
          default: tb_fail($sformatf("tb.cfg: unknown key '%s'", key));
        endcase
      end
      $fclose(fd);

      if (read_latency < 1) read_latency = 1;
      if (write_latency < 1) write_latency = 1;
      if (stall_percent > 95) stall_percent = 95;
      if (reset_cycles < 1) reset_cycles = 1;
      if (clocked_start < 0) tb_fail("tb.cfg: clocked_start must not be negative");
      if (long_stall_channels != 0 && (long_stall_cycles < 1 || long_stall_period <= long_stall_cycles))
        tb_fail("tb.cfg: long stalls need a length and a longer period");
    endfunction

    function int id_read_latency(int id);
      if (id == 0 && ref_read_latency >= 0) return ref_read_latency < 1 ? 1 : ref_read_latency;
      if (id == 1 && search_read_latency >= 0) return search_read_latency < 1 ? 1 : search_read_latency;
      return read_latency;
    endfunction
  endclass

  class pst_tb_memory;
    logic [127:0] words[longint unsigned];

    function void load(string path);
      int fd;
      string line;
      logic [39:0] address;
      logic [127:0] data;

      fd = $fopen(path, "r");
      if (fd == 0) tb_fail($sformatf("cannot open %s", path));
      while ($fgets(
          line, fd
      )) begin
        if (is_comment(line)) continue;
        if ($sscanf(line, "%h %h", address, data) != 2)
          tb_fail($sformatf("memory.hex: bad line '%s'", line));
        if (address[3:0] != 0)
          tb_fail($sformatf("memory.hex: address %h not 16-byte aligned", address));
        words[longint'(address)>>4] = data;
      end
      $fclose(fd);
      tb_info($sformatf("memory.hex: %0d words", words.num()));
    endfunction

    function logic [127:0] read(longint unsigned address);
      longint unsigned word = address >> 4;
      if (words.exists(word)) return words[word];
      return '0;
    endfunction

    function void write(longint unsigned address, logic [127:0] data, logic [15:0] strobe);
      logic [127:0] word = read(address);
      for (int b = 0; b < 16; b++) if (strobe[b]) word[8*b+:8] = data[8*b+:8];
      words[address>>4] = word;
    endfunction
  endclass

  class pst_tb_job;
    int number;
    int phase;
    int era;
    longint unsigned ref_base;
    longint unsigned search_base;
    longint unsigned out_base;
    longint unsigned pitch;
    int lines;
    int samples;
    logic [15:0] threshold;
    logic [7:0] tag;
    int status;

    // Geometry
    int columns;
    int rows;
    int records;
    int blocks;
    int line_beats;

    logic [63:0] expected[int];

    // Write side
    byte unsigned write_count[];
    bit block_issued[];
    int records_written;
    int bursts_issued;
    int bursts_answered;
    int okay_records;

    // Read side
    bit [LINE_BEATS_MAX-1:0] line_read[2][];
    int beats_read[2];
    int bursts_outstanding;
    longint unsigned last_read_offset[2];
    bit read_started[2];

    bit closed;
    bit error_seen;
    longint unsigned error_cycle;
    bit pushed;
    bit completed;
    longint unsigned push_cycle;
    longint unsigned start_cycle;
    longint unsigned end_cycle;

    function void prepare();
      columns = samples / 16;
      rows = (lines + 1) / 2;
      records = columns * rows;
      blocks = (records + BLOCK_RECORDS - 1) / BLOCK_RECORDS;
      line_beats = 2 * samples / BEAT_BYTES;
      if (status == STATUS_REFUSED) return;
      if (lines < 1 || lines > 192 || samples < 16 || samples > 2048 || samples % 16 != 0 ||
          pitch < 2 * samples || pitch % BLOCK_BYTES != 0)
        tb_fail($sformatf(
                "jobs.txt: job %0d is expected to run but its parameters are illegal", number));
      write_count  = new[records];
      block_issued = new[blocks];
      line_read[0] = new[lines];
      line_read[1] = new[lines];
    endfunction

    function string name();
      return $sformatf("job %0d (tag %02h)", number, tag);
    endfunction

    function longint unsigned stream_base(int stream);
      return stream == 0 ? ref_base : search_base;
    endfunction

    function bit stream_contains(int stream, longint unsigned address);
      longint unsigned base = stream_base(stream);
      return address >= base && address < base + longint'(lines) * pitch;
    endfunction

    function bit output_contains(longint unsigned address);
      return address >= out_base && address < out_base + 8 * longint'(records);
    endfunction

    function bit grace_over();
      return error_seen && tb_cycle > error_cycle + ABORT_GRACE_CYCLES;
    endfunction

    function bit read_open(int stream);
      return !closed && !grace_over() && beats_read[stream] < lines * line_beats;
    endfunction

    function bit write_open();
      return !closed && !grace_over() && bursts_issued < blocks;
    endfunction

    function int block_beats(int block);
      int left = records - block * BLOCK_RECORDS;
      if (left > BLOCK_RECORDS) left = BLOCK_RECORDS;
      return (left + 1) / 2;
    endfunction
  endclass

  class pst_tb_scoreboard;
    pst_tb_job jobs[$];
    pst_tb_job runs[$];
    int reset_position;
    int next_completion;
    int actual_fd;
    int era;
    longint unsigned last_progress_cycle;

    function void load_jobs(string path);
      int fd;
      string line;
      string word;
      string status;
      pst_tb_job job;
      int fields;
      logic [63:0] number, ref_base, search_base, out_base, pitch, lines, samples, threshold, tag;

      reset_position = -1;
      fd = $fopen(path, "r");
      if (fd == 0) tb_fail($sformatf("cannot open %s", path));
      while ($fgets(
          line, fd
      )) begin
        if (is_comment(line)) continue;
        void'($sscanf(line, "%s", word));
        if (word == "reset") begin
          reset_position = jobs.size();
          continue;
        end
        fields = $sscanf(
            line,
            "job %h %h %h %h %h %h %h %h %h %s",
            number,
            ref_base,
            search_base,
            out_base,
            pitch,
            lines,
            samples,
            threshold,
            tag,
            status
        );
        if (fields != 10) tb_fail($sformatf("jobs.txt: bad line '%s'", line));
        job = new;
        job.number = int'(number);
        job.phase = reset_position < 0 ? 0 : 1;
        job.ref_base = ref_base;
        job.search_base = search_base;
        job.out_base = out_base;
        job.pitch = pitch;
        job.lines = int'(lines);
        job.samples = int'(samples);
        job.threshold = threshold[15:0];
        job.tag = tag[7:0];
        case (status)
          "0": job.status = STATUS_DONE;
          "1": job.status = STATUS_READ_ERROR;
          "2": job.status = STATUS_WRITE_ERROR;
          "refused": job.status = STATUS_REFUSED;
          "reset": job.status = STATUS_ABANDONED;
          default: tb_fail($sformatf("jobs.txt: bad status '%s' for job %0d", status, job.number));
        endcase
        job.prepare();
        jobs.push_back(job);
      end
      $fclose(fd);
      tb_info($sformatf("jobs.txt: %0d jobs", jobs.size()));
    endfunction

    function pst_tb_job find_job(int number);
      foreach (jobs[i]) if (jobs[i].number == number) return jobs[i];
      return null;
    endfunction

    function void load_expected(string path);
      int fd;
      string line;
      logic [31:0] number;
      logic [31:0] index;
      logic [63:0] record;
      pst_tb_job job;

      fd = $fopen(path, "r");
      if (fd == 0) tb_fail($sformatf("cannot open %s", path));
      while ($fgets(
          line, fd
      )) begin
        if (is_comment(line)) continue;
        if ($sscanf(line, "rec %h %h %h", number, index, record) != 3)
          tb_fail($sformatf("expected.txt: bad line '%s'", line));
        job = find_job(int'(number));
        if (job == null) tb_fail($sformatf("expected.txt: record for unknown job %0d", number));
        if (int'(index) >= job.records)
          tb_fail($sformatf(
                  "expected.txt: index %0h past the %0d records of job %0d",
                  index,
                  job.records,
                  job.number
                  ));
        job.expected[int'(index)] = record;
      end
      $fclose(fd);

      foreach (jobs[i])
      if (jobs[i].status == STATUS_DONE && jobs[i].expected.num() != jobs[i].records)
        tb_fail($sformatf(
                "expected.txt: %0d of %0d records for job %0d",
                jobs[i].expected.num(),
                jobs[i].records,
                jobs[i].number
                ));
    endfunction

    function void open_actual(string path);
      actual_fd = $fopen(path, "w");
      if (actual_fd == 0) tb_fail($sformatf("cannot write %s", path));
    endfunction

    // Push accepted
    function void job_pushed(pst_tb_job job);
      job.pushed = 1;
      job.era = era;
      job.push_cycle = tb_cycle;
      runs.push_back(job);
    endfunction

    // Reset abandons every job that was queued or running
    function void reset_applied();
      foreach (runs[i]) runs[i].closed = 1;
      next_completion = runs.size();
      era++;
    endfunction

    function bit jobs_open();
      return next_completion < runs.size();
    endfunction

    function pst_tb_job running_job();
      if (next_completion < runs.size()) return runs[next_completion];
      return null;
    endfunction

    // Read requests
    function pst_tb_job read_owner(int stream, longint unsigned address);
      for (int i = 0; i < runs.size(); i++)
      if (runs[i].read_open(stream) && runs[i].stream_contains(stream, address)) return runs[i];
      return null;
    endfunction

    function void read_burst(pst_tb_job job, int stream, longint unsigned address, int beats);
      longint unsigned offset = address - job.stream_base(stream);
      int line = int'(offset / job.pitch);
      int start = int'(offset % job.pitch);
      int first = start / BEAT_BYTES;
      int expected_beats;

      last_progress_cycle = tb_cycle;
      if (start % BLOCK_BYTES != 0 || start >= 2 * job.samples)
        tb_fail($sformatf(
                "%s: read ID %0d at %h is at byte %0d of line %0d, not a burst start of the %0d-byte line",
                job.name(),
                stream,
                address,
                start,
                line,
                2 * job.samples
                ));
      expected_beats = (2 * job.samples - start) / BEAT_BYTES;
      if (expected_beats > 16) expected_beats = 16;
      if (beats != expected_beats)
        tb_fail($sformatf(
                "%s: read ID %0d at %h (line %0d byte %0d) has %0d beats, expected %0d",
                job.name(),
                stream,
                address,
                line,
                start,
                beats,
                expected_beats
                ));
      // Each stream requests its lines in line order and each line from its start
      if (job.read_started[stream] && offset <= job.last_read_offset[stream])
        tb_fail($sformatf(
                "%s: read ID %0d at %h (line %0d byte %0d) comes after the burst at offset %0h of the frame, out of line order",
                job.name(),
                stream,
                address,
                line,
                start,
                job.last_read_offset[stream]
                ));
      job.read_started[stream] = 1;
      job.last_read_offset[stream] = offset;
      for (int b = first; b < first + beats; b++) begin
        if (job.line_read[stream][line][b])
          tb_fail($sformatf(
                  "%s: line %0d of stream %0d read twice (beat %0d, burst at %h)",
                  job.name(),
                  line,
                  stream,
                  b,
                  address
                  ));
        job.line_read[stream][line][b] = 1;
      end
      job.beats_read[stream] += beats;
      job.bursts_outstanding++;
    endfunction

    function void read_done(pst_tb_job job);
      last_progress_cycle = tb_cycle;
      if (job != null) job.bursts_outstanding--;
    endfunction

    function void error_given(pst_tb_job job);
      if (job != null && !job.error_seen) begin
        job.error_seen  = 1;
        job.error_cycle = tb_cycle;
      end
    endfunction

    // Write requests
    function pst_tb_job write_owner(longint unsigned address);
      foreach (runs[i])
      if (runs[i].write_open() && runs[i].output_contains(address)) return runs[i];
      return null;
    endfunction

    function void write_burst(pst_tb_job job, longint unsigned address, int beats);
      longint unsigned offset = address - job.out_base;
      int block = int'(offset / BLOCK_BYTES);

      last_progress_cycle = tb_cycle;
      if (offset % BLOCK_BYTES != 0)
        tb_fail($sformatf(
                "%s: write burst at %h is not at a 256-byte block of the output at %h",
                job.name(),
                address,
                job.out_base
                ));
      if (job.block_issued[block])
        tb_fail($sformatf(
                "%s: write burst for block %0d at %h issued twice", job.name(), block, address));
      if (block != job.bursts_issued)
        tb_fail($sformatf(
                "%s: write burst for block %0d at %h issued after %0d blocks, out of raster order",
                job.name(),
                block,
                address,
                job.bursts_issued
                ));
      if (beats != job.block_beats(block))
        tb_fail($sformatf(
                "%s: write burst at %h (block %0d) has %0d beats, expected %0d",
                job.name(),
                address,
                block,
                beats,
                job.block_beats(
                    block
                )
                ));
      job.block_issued[block] = 1;
      job.bursts_issued++;
    endfunction

    function void write_record(pst_tb_job job, longint unsigned address, logic [63:0] record);
      int index = int'((address - job.out_base) / 8);

      if (index >= job.records)
        tb_fail($sformatf(
                "%s: record write at %h is past its %0d records", job.name(), address, job.records
                ));
      $fdisplay(actual_fd, "rec %0h %0h %016h", job.number, index, record);
      job.write_count[index]++;
      job.records_written++;
      if (job.write_count[index] > 1)
        tb_fail($sformatf(
                "%s: record %0d at %h written twice, seen %016h", job.name(), index, address, record
                ));
      if (job.status == STATUS_DONE && record !== job.expected[index])
        tb_fail($sformatf(
                "%s: record %0d at %h: expected %016h, seen %016h",
                job.name(),
                index,
                address,
                job.expected[index],
                record
                ));
    endfunction

    function void write_response(pst_tb_job job, bit okay, int records);
      last_progress_cycle = tb_cycle;
      job.bursts_answered++;
      if (okay) job.okay_records += records;
    endfunction

    // Completion pop, in run order
    function pst_tb_job completion(logic [31:0] entry, longint unsigned seen_cycle);
      pst_tb_job job;
      int status = int'(entry[9:8]);

      if (!entry[31]) tb_fail($sformatf("COMPLETION read %08h without the valid bit", entry));
      if (entry[30:10] != 0)
        tb_fail($sformatf("COMPLETION read %08h, bits 30:10 must be zero", entry));
      if (!jobs_open()) tb_fail($sformatf("completion %08h with no job running or queued", entry));
      job = runs[next_completion];
      if (job.status == STATUS_ABANDONED)
        tb_fail($sformatf(
                "%s: completion %08h seen, but the reset should abandon this job", job.name(), entry
                ));
      if (entry[7:0] != job.tag || status != job.status)
        tb_fail($sformatf(
                "%s: completion expected tag %02h status %0d, seen tag %02h status %0d",
                job.name(),
                job.tag,
                job.status,
                entry[7:0],
                status
                ));

      if (next_completion > 0 && runs[next_completion-1].completed && runs[next_completion-1].era == job.era &&
          runs[next_completion-1].end_cycle > job.push_cycle)
        job.start_cycle = runs[next_completion-1].end_cycle;
      else job.start_cycle = job.push_cycle;
      job.end_cycle = seen_cycle;
      job.completed = 1;
      job.closed = 1;
      next_completion++;
      last_progress_cycle = tb_cycle;

      if (job.bursts_outstanding != 0)
        tb_fail($sformatf(
                "%s: completion posted with %0d read bursts outstanding",
                job.name(),
                job.bursts_outstanding
                ));
      if (job.bursts_answered != job.bursts_issued)
        tb_fail($sformatf(
                "%s: completion posted with %0d of %0d write responses returned",
                job.name(),
                job.bursts_answered,
                job.bursts_issued
                ));
      if (status == STATUS_DONE) check_done(job);
      tb_info($sformatf(
              "%s completed with status %0d after %0d cycles",
              job.name(),
              status,
              job.end_cycle - job.start_cycle
              ));
      return job;
    endfunction

    function void check_done(pst_tb_job job);
      for (int i = 0; i < job.records; i++)
      if (job.write_count[i] != 1)
        tb_fail($sformatf(
                "%s: record %0d at %h written %0d times, expected %016h",
                job.name(),
                i,
                job.out_base + 8 * i,
                job.write_count[i],
                job.expected[i]
                ));
      if (job.bursts_issued != job.blocks || job.okay_records != job.records)
        tb_fail($sformatf(
                "%s: %0d of %0d bursts issued, %0d of %0d records answered OKAY",
                job.name(),
                job.bursts_issued,
                job.blocks,
                job.okay_records,
                job.records
                ));
      for (int stream = 0; stream < 2; stream++)
      for (int line = 0; line < job.lines; line++)
      for (int b = 0; b < job.line_beats; b++)
      if (!job.line_read[stream][line][b])
        tb_fail($sformatf(
                "%s: beat %0d of line %0d (%h) of stream %0d never read",
                job.name(),
                b,
                line,
                job.stream_base(
                    stream
                ) + line * job.pitch + 16 * b,
                stream
                ));
    endfunction

    // Every job of the last era must have completed
    function void final_check();
      if (jobs_open()) tb_fail($sformatf("%s never completed", runs[next_completion].name()));
      $fclose(actual_fd);
    endfunction

    function void write_figures(string path);
      int fd;
      longint unsigned first = 0;
      longint unsigned last = 0;
      bit any;

      fd = $fopen(path, "w");
      if (fd == 0) tb_fail($sformatf("cannot write %s", path));
      foreach (runs[i]) begin
        if (!runs[i].completed || runs[i].era != era) continue;
        $fdisplay(fd, "cycles_job%0d %0d", runs[i].number, runs[i].end_cycle - runs[i].start_cycle);
        if (!any) first = runs[i].push_cycle;
        last = runs[i].end_cycle;
        any  = 1;
      end
      if (any) $fdisplay(fd, "cycles_total %0d", last - first);
      $fclose(fd);
    endfunction

    function string pending();
      string text = "";
      pst_tb_job job = running_job();
      if (job == null) return "no job running or queued";
      text = $sformatf(
          "%s running since cycle %0d: %0d of %0d records written, %0d of %0d bursts issued, %0d answered, %0d read bursts outstanding, ref beats %0d/%0d, search beats %0d/%0d",
          job.name(),
          job.push_cycle,
          job.records_written,
          job.records,
          job.bursts_issued,
          job.blocks,
          job.bursts_answered,
          job.bursts_outstanding,
          job.beats_read[0],
          job.lines * job.line_beats,
          job.beats_read[1],
          job.lines * job.line_beats
      );
      if (job.error_seen) text = {text, $sformatf(", error given at cycle %0d", job.error_cycle)};
      text = {text, $sformatf(", %0d later jobs queued", runs.size() - next_completion - 1)};
      return text;
    endfunction
  endclass

endpackage
