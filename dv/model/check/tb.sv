module tb;

  import mnc_pkg::*;
  import mnc_model_pkg::*;

  localparam longint unsigned InAddr = 64'h10_0000;
  localparam longint unsigned OutAddr = 64'h80_0000;
  localparam longint unsigned HarqAddr = 64'hC0_0000;

  int unsigned errors;
  int unsigned checks;

  // model rate recovery against the py3gpp reference buffers
  task automatic check_ratrec(string folder);
    string         names      [$];
    mnc_model_case tc;
    mnc_model_blk  blk;
    byte           llr        [$];
    byte           start      [$];
    int unsigned   mismatches;
    if (mnc_model_case::read_list(
            {folder, "/ratrec_list.txt"}, names
        ) != 0 || names.size() == 0) begin
      $fatal(1, "no rate-recovery list in %s", folder);
    end
    foreach (names[i]) begin
      tc = new();
      if (tc.load(folder, names[i]) != 0) $fatal(1, "cannot read case %s", names[i]);
      blk = new();
      blk.set((tc.get("bg") == 2) ? ModelBg2 : ModelBg1, tc.get("zc"), tc.get("kprime"), tc.get(
              "filler"), tc.get("ncb"), tc.get("rv"), tc.get("qm"), tc.get("e0"));
      if (blk.k0 != tc.get("k0")) begin
        $error("%s: k0 %0d, reference %0d", names[i], blk.k0, tc.get("k0"));
        errors++;
      end
      llr.delete();
      for (int unsigned p = 0; p < blk.e; p++) llr.push_back(byte'(tc.llr[p]));
      mnc_model_ratrec::recover(blk, llr, start);

      // second transmission combined onto the first
      if (tc.params.exists("rv2")) begin
        for (int unsigned k = 0; k < blk.ncb; k++) start.push_back(blk.slot.circ[k]);
        llr.delete();
        for (int unsigned p = 0; p < tc.get("e2"); p++) llr.push_back(byte'(tc.llr2[p]));
        blk.set(blk.bg, blk.zc, blk.kprime, blk.filler, blk.ncb, tc.get("rv2"), blk.qm, tc.get("e2"
                ));
        if (blk.k0 != tc.get("k0_2")) begin
          $error("%s: second k0 %0d, reference %0d", names[i], blk.k0, tc.get("k0_2"));
          errors++;
        end
        mnc_model_ratrec::recover(blk, llr, start);
        start.delete();
      end
      mismatches = 0;
      for (int unsigned k = 0; k < blk.n; k++) begin
        if (blk.slot.circ[k] != byte'(tc.circ[k])) begin
          if (mismatches < 5) begin
            $error("%s: position %0d model %0d reference %0d", names[i], k, blk.slot.circ[k],
                   byte'(tc.circ[k]));
          end
          mismatches++;
        end
      end
      errors += mismatches;
      checks++;
      $display("ratrec %s: %0d positions, %0d mismatches", names[i], blk.n, mismatches);
    end
  endtask

  // results of the second implementation, where the case has them
  task automatic compare_reference(string folder, string name, mnc_model_case tc,
                                   mnc_model_job job);
    int          fd;
    string       line;
    int          r;
    int          iters;
    int          conv;
    int          total;
    int          last;
    int          model_total;
    int unsigned mismatches;
    fd = $fopen({folder, "/", name, "/dec_ref.txt"}, "r");
    if (fd == 0) return;
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.substr(
              0, 1
          ) == "//" || $sscanf(
              line, "%d %d %d %d %d", r, iters, conv, total, last
          ) != 5)
        continue;
      if (r >= job.blks.size()) begin
        $error("%s: reference block %0d out of range", name, r);
        errors++;
        continue;
      end
      mismatches = 0;
      for (int unsigned k = 0; k < job.blks[r].hard.size(); k++) begin
        if (job.blks[r].hard[k] != tc.hard_bit(r, k)) mismatches++;
      end
      model_total = 0;
      foreach (job.blks[r].fails[t]) model_total += job.blks[r].fails[t];
      if (job.blks[r].iters != iters || job.blks[r].converged != conv[0] || mismatches != 0 ||
          model_total != total || job.blks[r].fails[$] != last) begin
        $error(
            "%s cb %0d: model %0d iterations converged %0d failed checks %0d last %0d, reference %0d %0d %0d %0d, %0d bits differ",
            name, r, job.blks[r].iters, job.blks[r].converged, model_total, job.blks[r].fails[$],
            iters, conv, total, last, mismatches);
        errors++;
      end
      checks++;
    end
    $fclose(fd);
  endtask

  // whole jobs: decoded bits against the transmitted ones
  task automatic check_decode(string folder, mnc_model_sched sched);
    string          names       [$];
    mnc_model_case  tc;
    mnc_model_job   job;
    mnc_model_mem_t mem;
    mnc_desc_t      desc;
    int unsigned    bit_errors;
    int unsigned    byte_errors;
    if (mnc_model_case::read_list(
            {folder, "/decode_list.txt"}, names
        ) != 0 || names.size() == 0) begin
      $fatal(1, "no decode list in %s", folder);
    end
    foreach (names[i]) begin
      tc = new();
      if (tc.load(folder, names[i]) != 0) $fatal(1, "cannot read case %s", names[i]);
      mem.delete();
      tc.place(mem, InAddr);
      desc = tc.desc(InAddr, OutAddr, HarqAddr);
      job  = new();
      job.run(desc, tc.ctrl(), sched, mem);
      compare_reference(folder, names[i], tc, job);

      bit_errors = 0;
      foreach (job.blks[r]) begin
        for (int unsigned k = 0; k < job.blks[r].hard.size(); k++) begin
          if (job.blks[r].hard[k] != tc.info_bit(r, k)) bit_errors++;
        end
      end
      byte_errors = 0;
      if (job.out_bytes.size() != tc.get("out_bytes")) begin
        $error("%s: %0d output bytes, expected %0d", names[i], job.out_bytes.size(), tc.get(
               "out_bytes"));
        errors++;
      end
      foreach (job.out_bytes[b]) begin
        if (job.out_bytes[b] != tc.tb[b]) byte_errors++;
      end
      $display(
          "decode %s: iterations %0d total %0d, status %s, bit errors %0d, stream byte errors %0d",
          names[i], job.record.max_iter_used, job.record.total_iter, job.record.status.name(),
          bit_errors, byte_errors);
      if (tc.get("decodes") == 0) begin
        $display("decode %s: low-SNR stress case, compared with the second implementation only",
                 names[i]);
      end else if (bit_errors != 0 || byte_errors != 0 || job.record.status != StatusOk) begin
        $error("%s: decoded block differs from the transmitted one", names[i]);
        errors++;
      end
      checks++;
    end
  endtask

  // a store, then a combining job on the stored regions, through job addressing
  task automatic check_harq(string folder, string name, mnc_model_sched sched);
    mnc_model_case  tc;
    mnc_model_job   first;
    mnc_model_job   second;
    mnc_model_mem_t mem;
    mnc_desc_t      desc;
    mnc_model_blk   blk;
    byte            llr        [$];
    byte            start      [$];
    int unsigned    mismatches;
    tc = new();
    if (tc.load(folder, name) != 0) $fatal(1, "cannot read case %s", name);
    tc.place(mem, InAddr);
    desc = tc.desc(InAddr, OutAddr, HarqAddr);
    desc.harq_store = 1'b1;
    first = new();
    first.run(desc, tc.ctrl(), sched, mem);
    foreach (first.harq_out[a]) mem[a] = first.harq_out[a];
    desc.harq_combine = 1'b1;
    second = new();
    second.run(desc, tc.ctrl(), sched, mem);

    // expected regions: the same values recovered twice, saturating
    mismatches = 0;
    foreach (first.blks[r]) begin
      blk = new();
      blk.from_desc(desc, r);
      llr.delete();
      start.delete();
      for (int unsigned p = 0; p < blk.e; p++) begin
        llr.push_back(byte'(mem[first.blks[r].llr_addr+64'(p)]));
      end
      for (int unsigned k = 0; k < blk.ncb; k++) start.push_back(first.blks[r].slot.circ[k]);
      mnc_model_ratrec::recover(blk, llr, start);
      for (int unsigned k = 0; k < blk.ncb; k++) begin
        if (second.harq_out[HarqAddr+64'(r)*harq_stride(
                blk.ncb
            )+64'(k)] != byte'(blk.slot.circ[k])) begin
          mismatches++;
        end
      end
    end
    $display("harq %s: %0d blocks stored and combined, %0d mismatches, status %s", name,
             first.blks.size(), mismatches, second.record.status.name());
    if (mismatches != 0 || second.harq_out.size() != first.harq_out.size()) begin
      $error("%s: combined HARQ regions differ", name);
      errors++;
    end
    checks++;
  endtask

  initial begin
    string          sched_path;
    string          cases;
    string          ratrec;
    mnc_model_sched sched;
    errors = 0;
    checks = 0;
    if (!$value$plusargs("sched=%s", sched_path))
      sched_path = "dv/tests/cases/sched/sched_image.hex";
    if (!$value$plusargs("cases=%s", cases)) cases = "dv/tests/cases";
    sched = new();
    if (sched.load_hex(sched_path) != 0) $fatal(1, "cannot parse schedule image %s", sched_path);
    if ($value$plusargs("ratrec=%s", ratrec)) begin
      check_ratrec(ratrec);
    end else if (!$test$plusargs("no_ratrec")) begin
      $fatal(1, "rate-recovery reference folder missing, give +ratrec=DIR or +no_ratrec");
    end
    check_decode(cases, sched);
    if (!$test$plusargs("no_harq")) check_harq("dv/tests/cases", "bg2_z208_c2", sched);
    if (errors != 0) $fatal(1, "%0d errors in %0d checks", errors, checks);
    $display("PASS model_check");
    $finish;
  end

endmodule
