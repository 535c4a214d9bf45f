  // tag write-back (SR-7)

  localparam int unsigned TagCodeBits = TagW + EccSynW;
  localparam int unsigned TagRamRows = 128;
  localparam int LkTags = 0;
  localparam int FwdTags = 1;

  typedef logic [TagCodeBits-1:0] tag_word_t;

  // write-back events seen at the tag RAMs' write ports
  int wb_made[2];
  int wb_merged[2];
  int wb_gone[2];
  int tag_reads[2];
  int tag_watch_set = -1;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (u_dut.u_tags.g_port[0].wb_write != '0) begin
        wb_made[0]++;
        if (u_dut.u_tags.wr_i.valid) wb_merged[0]++;
      end
      if (u_dut.u_tags.g_port[1].wb_write != '0) begin
        wb_made[1]++;
        if (u_dut.u_tags.wr_i.valid) wb_merged[1]++;
      end
      if ((u_dut.u_tags.g_port[0].wb_q.ways & ~u_dut.u_tags.g_port[0].wb_live) != '0) wb_gone[0]++;
      if ((u_dut.u_tags.g_port[1].wb_q.ways & ~u_dut.u_tags.g_port[1].wb_live) != '0) wb_gone[1]++;
      if (u_dut.u_tags.lk_re_i && (int'(u_dut.u_tags.lk_set_i) == tag_watch_set)) tag_reads[0]++;
      if (u_dut.u_tags.fwd_re_i && (int'(u_dut.u_tags.fwd_set_i) == tag_watch_set)) tag_reads[1]++;
    end
  end

  // stored word of one way's tag, read from the macro model
  `define TB_TAG_WORD(RAM, WAY, ROW) \
    u_dut.u_tags.g_way[WAY].RAM.g_macros.g_rows[ROW].g_cols[0].g_m.u_macro.mem[addr][TagCodeBits-1:0]

  function automatic tag_word_t tag_word(int ram, int set, int way);
    int addr;
    addr = set % TagRamRows;
    case ({
      ram[0], way[1:0], set >= TagRamRows
    })
      4'b0000: return `TB_TAG_WORD(u_lk_ram, 0, 0);
      4'b0001: return `TB_TAG_WORD(u_lk_ram, 0, 1);
      4'b0010: return `TB_TAG_WORD(u_lk_ram, 1, 0);
      4'b0011: return `TB_TAG_WORD(u_lk_ram, 1, 1);
      4'b0100: return `TB_TAG_WORD(u_lk_ram, 2, 0);
      4'b0101: return `TB_TAG_WORD(u_lk_ram, 2, 1);
      4'b0110: return `TB_TAG_WORD(u_lk_ram, 3, 0);
      4'b0111: return `TB_TAG_WORD(u_lk_ram, 3, 1);
      4'b1000: return `TB_TAG_WORD(u_fwd_ram, 0, 0);
      4'b1001: return `TB_TAG_WORD(u_fwd_ram, 0, 1);
      4'b1010: return `TB_TAG_WORD(u_fwd_ram, 1, 0);
      4'b1011: return `TB_TAG_WORD(u_fwd_ram, 1, 1);
      4'b1100: return `TB_TAG_WORD(u_fwd_ram, 2, 0);
      4'b1101: return `TB_TAG_WORD(u_fwd_ram, 2, 1);
      4'b1110: return `TB_TAG_WORD(u_fwd_ram, 3, 0);
      default: return `TB_TAG_WORD(u_fwd_ram, 3, 1);
    endcase
  endfunction

  `undef TB_TAG_WORD

  function automatic tag_t tag_of(longint laddr);
    return tag_t'(laddr >> SetW);
  endfunction

  // The clean RAM of the two holds the allocation's code, so it names the way of a line and
  // gives the word expected in the other RAM.
  function automatic int way_of(int clean_ram, longint laddr);
    for (int w = 0; w < Ways; w++) begin
      if (tag_word(clean_ram, set_of(laddr), w) [TagW-1:0] == tag_of(laddr)) return w;
    end
    return -1;
  endfunction

  function automatic tag_word_t flip_pattern(int bitpos);
    tag_word_t pattern;
    pattern = '0;
    pattern[bitpos%TagCodeBits] = 1'b1;
    return pattern;
  endfunction

  // every way holding one of the given lines reads back alike in both RAMs with the line's tag
  function automatic void check_tag_rams(string label, longint lines[$]);
    foreach (lines[i]) begin
      int way;
      way = way_of(LkTags, lines[i]);
      if (way < 0) way = way_of(FwdTags, lines[i]);
      if (way < 0) begin
        fail($sformatf("%s: line %0h in neither tag RAM", label, lines[i]));
      end else if (tag_word(
              LkTags, set_of(lines[i]), way
          ) !== tag_word(
              FwdTags, set_of(lines[i]), way
          )) begin
        fail($sformatf(
             "%s: way %0d of set %0d holds %h in the lookup RAM and %h in fwd's",
             label,
             way,
             set_of(
                 lines[i]
             ),
             tag_word(
                 LkTags, set_of(lines[i]), way
             ),
             tag_word(
                 FwdTags, set_of(lines[i]), way
             )
             ));
      end
    end
  endfunction

  function automatic void check_records(string label, int corrected_before, int expected,
                                        longint laddr);
    int seen;
    seen = n_corrected - corrected_before;
    if (seen != expected) begin
      fail($sformatf(
           "%s: %0d corrected records for one flipped tag, %0d expected", label, seen, expected));
    end else if ((expected != 0) && (last_ecc_addr[AddrW-1:LineOffW] != line_addr_t'(laddr))) begin
      fail($sformatf("%s: corrected tag recorded at %h", label, last_ecc_addr));
    end
  endfunction

  // a committed line of pair 0 whose tag is flipped in one RAM at its allocation
  task automatic flipped_line(int ram, longint laddr, int bitpos, bit commit_line);
    int waited;
    n_inj = 0;
    inj_target = (ram == LkTags) ? InjTagWr : InjTagFwd;
    inj_double = 0;
    inj_bitpos = bitpos;
    inj_req = 1;
    wait_cycles(3);
    for (int k = 0; k < 4; k++) beat_q[0].push_back(random_beat(0, laddr, k));
    wait_accept(0, waited);
    if (commit_line) begin
      req_marker[0] = 1;
      wait_cycles(30);
    end
    if (n_inj != 1) fail("tag injection not taken by the line's allocation");
    inj_target = InjSbuf;
  endtask

  // one beat in each of a run of consecutive lines, which allocates in most cycles
  function automatic void stream_lines(int pair, longint first, int count);
    for (int k = 0; k < count; k++) beat_q[pair].push_back(random_beat(pair, first + k, 0));
  endfunction

  // a single-bit flip read by many lookups and fwd reads is recorded once and corrected in place
  task automatic sr7_reads_directed();
    gen_random   = 0;
    fwd_enable   = 0;
    drain_enable = 0;
    quota_limit  = 2000;
    for (int ram = 0; ram < 2; ram++) begin
      longint la;
      longint lb[2];
      int set;
      int way;
      int bitpos;
      int corrected_before;
      int waited;
      tag_word_t flipped;
      set = 150 + ram;
      la = (longint'(5) << SetW) | longint'(set);
      lb[0] = (longint'(6) << SetW) | longint'(set);
      lb[1] = (longint'(7) << SetW) | longint'(set + 64);
      bitpos = $urandom_range(0, TagCodeBits - 1);
      corrected_before = n_corrected;
      tag_watch_set = set;
      flipped_line(ram, la, bitpos, 1);
      way = way_of(1 - ram, la);
      if (way < 0) begin
        fail("flipped line not found in the clean tag RAM");
        continue;
      end
      flipped = tag_word(ram, set, way);
      if ((flipped != (tag_word(
              1 - ram, set, way
          ) ^ flip_pattern(
              bitpos
          ))) && (flipped != tag_word(
              1 - ram, set, way
          ))) begin
        fail($sformatf("tag RAM %0d holds %h, neither the flipped nor the clean word", ram, flipped
             ));
      end
      tag_reads = '{0, 0};

      // lookups that hit pair 1's open line in the set after each beat of another line, and fwd
      // reads of the flipped line
      for (int k = 0; k < 8; k++) beat_q[1].push_back(random_beat(1, lb[k%2], k % 4));
      wait_accept(1, waited);
      for (int k = 0; k < 6; k++) begin
        fwd_read(1 + k % 2, la);
        while (fwd_busy) wait_cycles(1);
      end
      wait_cycles(10);

      if ((tag_reads[0] < 4) || (tag_reads[1] < 4)) begin
        fail($sformatf(
             "set %0d read %0d times in the lookup RAM and %0d in fwd's",
             set,
             tag_reads[0],
             tag_reads[1]
             ));
      end
      check_records($sformatf("tag RAM %0d bit %0d", ram, bitpos), corrected_before, 1, la);
      if (last_ecc_pair != 0) fail("corrected tag recorded for another pair");
      check_tag_rams($sformatf("tag RAM %0d after the reads", ram), {la, lb[0], lb[1]});
      req_marker[1] = 1;
      drain_enable  = 1;
      quiesce(5000);
      drain_enable = 0;
    end
    tag_watch_set = -1;
  endtask

  // A new line of another pair in the set of a flipped tag, with a read of the set at each offset
  // around its lookup. The write-back meets the new line's tag write in some of them.
  localparam int LkSweep = 8;

  task automatic sr7_alloc_directed();
    int merged_before[2];
    gen_random = 0;
    fwd_enable = 0;
    quota_limit = 2000;
    merged_before = wb_merged;
    for (int ram = 0; ram < 2; ram++) begin
      for (int offset = 0; offset < ((ram == LkTags) ? LkSweep * LkSweep : 8); offset++) begin
        longint la;
        longint lb;
        longint lc;
        longint ld;
        longint present[$];
        int set;
        int corrected_before;
        int waited;
        int last_pair;
        set = (ram == LkTags) ? 40 + offset : 160 + offset;
        last_pair = (ram == LkTags) ? 0 : 3;
        la = (longint'(5) << SetW) | longint'(set);
        lb = (longint'(6) << SetW) | longint'(set);
        lc = (longint'(7) << SetW) | longint'(set);
        ld = (longint'(8) << SetW) | longint'(set);
        drain_enable = 0;
        corrected_before = n_corrected;
        if (ram == LkTags) begin
          // Pair 1's new line is looked up before the flipped tag is written and pair 2's read of
          // the set follows, each at its own offset, so that the first read that finds the flip
          // comes two cycles before pair 1's tag write in some of them.
          beat_q[2].push_back(random_beat(2, lc, 0));
          beat_q[2].push_back(random_beat(2, lc + 1, 0));
          wait_accept(2, waited);
          n_inj = 0;
          inj_target = InjTagWr;
          inj_double = 0;
          inj_bitpos = $urandom_range(0, TagCodeBits - 1);
          inj_req = 1;
          wait_cycles(3);
          beat_q[3].push_back(random_beat(3, la, 0));
          for (int c = 0; c <= LkSweep; c++) begin
            if (c == offset % LkSweep) beat_q[1].push_back(random_beat(1, lb, 0));
            if (c == offset / LkSweep) beat_q[2].push_back(random_beat(2, lc, 1));
            wait_cycles(1);
          end
          wait_accept(1, waited);
          wait_accept(2, waited);
          wait_accept(3, waited);
          wait_cycles(6);
          if (n_inj != 1) fail("tag injection not taken by the line's allocation");
          inj_target = InjSbuf;
        end else begin
          flipped_line(ram, la, $urandom_range(0, TagCodeBits - 1), 1);
          beat_q[1].push_back(random_beat(1, lb, 0));
          wait_cycles(offset);
          fwd_read(2, la);
          wait_accept(1, waited);
          while (fwd_busy) wait_cycles(1);
        end
        wait_cycles(6);

        // a last read of each RAM finds any flip still in place
        fwd_read(3, la);
        while (fwd_busy) wait_cycles(1);
        beat_q[last_pair].push_back(random_beat(last_pair, ld, 0));
        wait_accept(last_pair, waited);
        wait_cycles(6);

        check_records($sformatf("allocation beside tag RAM %0d, offset %0d", ram, offset),
                      corrected_before, 1, la);
        present = {la, lb, ld};
        if (ram == LkTags) present.push_back(lc);
        check_tag_rams($sformatf("allocation beside tag RAM %0d, offset %0d", ram, offset),
                       present);
        for (int p = 0; p < NumPairs; p++) req_marker[p] = 1;
        drain_enable = 1;
        quiesce(5000);
      end
    end
    for (int ram = 0; ram < 2; ram++) begin
      $display("tag RAM %0d: %0d write-backs merged with an allocation", ram,
               wb_merged[ram] - merged_before[ram]);
      if (wb_merged[ram] == merged_before[ram]) begin
        fail($sformatf("no write-back of tag RAM %0d went with an allocation", ram));
      end
    end
  endtask

  // A flipped tag read at each offset after the drain picks its line, while allocations in other
  // sets hold write-backs back, then a new line in the set that may take the freed way. The
  // write-back must not land after the way was freed.
  task automatic sr7_freed_directed();
    int gone_before[2];
    int reused;
    gen_random = 0;
    fwd_enable = 0;
    quota_limit = 2000;
    gone_before = wb_gone;
    reused = 0;
    free_delay = 1;
    for (int ram = 0; ram < 2; ram++) begin
      for (int offset = 0; offset < 16; offset++) begin
        longint la;
        longint lb[2];
        longint lc;
        int set;
        int way;
        int corrected_before;
        int waited;
        set = 180 + ram * 16 + offset;
        la = (longint'(5) << SetW) | longint'(set);
        lb[0] = (longint'(6) << SetW) | longint'(set);
        lb[1] = (longint'(7) << SetW) | longint'(set + 32);
        lc = (longint'(8) << SetW) | longint'(set);
        drain_enable = 0;
        for (int k = 0; k < 2; k++) beat_q[1].push_back(random_beat(1, lb[k], 0));
        wait_accept(1, waited);
        corrected_before = n_corrected;
        flipped_line(ram, la, $urandom_range(0, TagCodeBits - 1), 1);
        way = way_of(1 - ram, la);

        // the line leaves by the drain, and the set is read a set number of cycles after
        drain_enable = 1;
        while (!(drain_pick_fire && (drain_pick == 0))) @(negedge clk_i);
        stream_lines(2, (longint'(9) << SetW) | longint'(set + 1), 16);
        stream_lines(3, (longint'(10) << SetW) | longint'(set + 1), 16);
        wait_cycles(offset);
        if (ram == LkTags) beat_q[1].push_back(random_beat(1, lb[0], 1));
        else fwd_read(1, lb[0]);
        beat_q[2].push_back(random_beat(2, lc, 0));
        wait_accept(1, waited);
        wait_accept(2, waited);
        wait_accept(3, waited);
        while (fwd_busy) wait_cycles(1);
        wait_cycles(8);
        if ((way >= 0) && (way_of(1 - ram, lc) == way)) reused++;

        if (n_corrected - corrected_before > 1) begin
          fail($sformatf(
               "%0d records for one flipped tag freed at offset %0d",
               n_corrected - corrected_before,
               offset
               ));
        end
        check_tag_rams($sformatf("freed line of tag RAM %0d, offset %0d", ram, offset), {lb[0], lc
                       });
        for (int p = 1; p < NumPairs; p++) req_marker[p] = 1;
        quiesce(5000);
      end
    end
    $display("write-backs dropped for a freed way: %0d and %0d, freed ways reused %0d",
             wb_gone[0] - gone_before[0], wb_gone[1] - gone_before[1], reused);
    // the fwd read's timing against the free is not steered here, so only the lookup's is required
    if (wb_gone[LkTags] == gone_before[LkTags]) begin
      fail("no write-back of the lookup's tag RAM waited for a way freed after its read");
    end
  endtask
