// reset

task automatic apply_reset(input int unsigned cycles = 8);
  rst_n = 1'b0;
  apb_if.req = '0;
  repeat (cycles) @(negedge clk);
  rst_n = 1'b1;
  sb.reset();
  host.ring_tail = 0;
  @(negedge clk);
endtask

// memory backdoor, kept in step with the scoreboard's copy

function automatic void poke(input longint unsigned addr, input byte unsigned value);
  u_mem.write_byte(addr, value);
  sb.exp_mem[addr] = value;
endfunction

function automatic byte unsigned clip_llr(input int value);
  if (value > 127) return 8'd127;
  if (value < -128) return 8'h80;
  return byte'(value);
endfunction

// uniform LLRs in [-amplitude, amplitude]
function automatic void stage_random_llrs(input longint unsigned addr, input longint unsigned count,
                                          input int amplitude);
  for (longint unsigned i = 0; i < count; i++) begin
    poke(addr + i, clip_llr($urandom_range(2 * amplitude, 0) - amplitude));
  end
endfunction

// the all-zero codeword through a noisy channel, so every transmitted bit is 0
function automatic void stage_zero_codeword(
    input longint unsigned addr, input longint unsigned count, input int mean, input int spread);
  for (longint unsigned i = 0; i < count; i++) begin
    poke(addr + i, clip_llr(mean + $urandom_range(2 * spread, 0) - spread));
  end
endfunction

function automatic void stage_bytes(input longint unsigned addr, input longint unsigned count,
                                    input int value);
  for (longint unsigned i = 0; i < count; i++) poke(addr + i, clip_llr(value));
endfunction

// job scripts

task automatic load_schedule(input longint unsigned base = SchedAddr);
  logic [127:0] words[$];
  int fd;
  string line;
  logic [127:0] word;
  fd = $fopen(sched_path, "r");
  if (fd == 0) $fatal(1, "cannot open the schedule image %s", sched_path);
  while ($fgets(
      line, fd
  ) > 0) begin
    if (line.len() >= 2 && line.substr(0, 1) == "//") continue;
    if ($sscanf(line, "%h", word) == 1) words.push_back(word);
  end
  $fclose(fd);
  if (words.size() == 0) $fatal(1, "schedule image %s is empty", sched_path);
  foreach (words[i]) begin
    for (int b = 0; b < 16; b++) poke(base + 64'(16 * i + b), words[i][8*b+:8]);
  end
  if (sb.sched.parse_words(words) != 0) $fatal(1, "the model refused the schedule image");
  host.sched_load(base);
endtask

// compares memory with the model's writes and looks for writes anywhere else
task automatic check_memory();
  int unsigned bad;
  int unsigned stray;
  bad   = 0;
  stray = 0;
  foreach (sb.exp_written[addr]) begin
    if (u_mem.read_byte(addr) != sb.exp_mem[addr] || !u_mem.written.exists(addr)) begin
      bad++;
      if (bad <= MaxMismatches || $test$plusargs("all_mismatches")) begin
        sb.fail($sformatf(
                "memory 0x%010h = 0x%02h (%s), expected 0x%02h",
                addr,
                u_mem.read_byte(
                    addr
                ),
                u_mem.written.exists(
                    addr
                ) ? "written" : "not written",
                sb.exp_mem[addr]
                ));
      end
    end
  end
  foreach (u_mem.written[addr]) begin
    if (!sb.exp_written.exists(addr) && !sb.free_range.exists(addr)) begin
      stray++;
      if (stray <= MaxMismatches)
        sb.fail($sformatf("write to 0x%010h outside every expected range", addr));
    end
  end
  if (bad + stray != 0) begin
    sb.fail($sformatf("%0d memory bytes differ, %0d stray bytes written", bad, stray));
  end
  $display("tb: memory compared, %0d bytes expected", sb.exp_written.size());
endtask

// standard bring-up used by most tests
task automatic bring_up(input bit overlap = 1'b1, input bit dual = 1'b0);
  apply_reset();
  host.apb_check(RegId, IdValue);
  load_schedule();
  host.program_config();
  host.set_ctrl(1'b1, overlap, dual);
endtask

task automatic finish_test();
  host.drain();
  host.idle(64);
  sb.check_all_posted();
  check_memory();
  $display("tb: %0d records checked, %0d AR, %0d AW, peak %0d reads %0d writes outstanding",
           sb.records, u_mem.ar_count, u_mem.aw_count, u_mem.peak_reads, u_mem.peak_writes);
endtask
