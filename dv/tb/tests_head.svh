// requests of the I/O unit's head placed at fixed counts of pair 0 by the io_head programs

// cycles from a held load-reserved's acceptance within which it and the read behind it are
// answered; a close in front, a commit and two fwd reads take a few hundred
localparam int unsigned HeadAnswerBound = 4000;

typedef struct {
  longint unsigned addr;
  core_id_t        id;
  bit              lock;
  logic [7:0]      len;
  logic [2:0]      size;
  axi_burst_e      burst;
  longint unsigned accepted;
  longint unsigned answered;
  int unsigned     beats;
} head_read_t;

typedef struct {
  int unsigned      read;
  logic [DataW-1:0] data;
  axi_resp_e        resp;
} head_beat_t;

typedef struct {
  longint unsigned  addr;
  logic [DataW-1:0] data;
  logic [StrbW-1:0] strb;
} head_write_t;

bit          head_watch;
head_read_t  head_reads     [2] [$];
head_beat_t  head_beats     [2] [$];
mgr_ax_t     head_mgr_ars   [$];
mgr_ax_t     head_mgr_aws   [$];
axi_w_t      head_mgr_w     [$];
int unsigned head_mgr_beat;
head_write_t head_mgr_writes[$];

initial head_watch = 0;

function automatic longint unsigned head_beat_addr(longint unsigned addr, int unsigned len,
                                                   axi_burst_e burst, int unsigned beat);
  longint unsigned span;
  span = 16 * (longint'(len) + 1);
  if (burst == BurstWrap) return (addr & ~(span - 1)) | ((addr + 16 * beat) & (span - 1));
  return (addr & ~longint'(15)) + 16 * beat;
endfunction

// reads of both cores of pair 0 with their answers, and the manager port's reads and writes
always @(posedge clk) begin
  if (!rst_n) begin
    for (int c = 0; c < 2; c++) begin
      head_reads[c].delete();
      head_beats[c].delete();
    end
    head_mgr_ars.delete();
    head_mgr_aws.delete();
    head_mgr_w.delete();
    head_mgr_writes.delete();
    head_mgr_beat = 0;
  end else if (head_watch) begin
    for (int c = 0; c < 2; c++) begin
      if (core_rsp[c].r_valid && core_req[c].r_ready && !ctrl_out[c].halt) begin
        int found;
        found = -1;
        foreach (head_reads[c][k])
        if (found < 0 && head_reads[c][k].answered == 0 && head_reads[c][k].id == core_rsp[c].r.id)
          found = k;
        if (found >= 0) begin
          head_beat_t beat;
          beat.read = found;
          beat.data = core_rsp[c].r.data;
          beat.resp = core_rsp[c].r.resp;
          head_beats[c].push_back(beat);
          head_reads[c][found].beats++;
          if (core_rsp[c].r.last) head_reads[c][found].answered = cycle;
        end
      end
      if (core_req[c].ar_valid && core_rsp[c].ar_ready) begin
        head_read_t read;
        read.addr = longint'(core_req[c].ar.addr);
        read.id = core_req[c].ar.id;
        read.lock = core_req[c].ar.lock;
        read.len = core_req[c].ar.len;
        read.size = core_req[c].ar.size;
        read.burst = core_req[c].ar.burst;
        read.accepted = cycle;
        read.answered = 0;
        read.beats = 0;
        head_reads[c].push_back(read);
      end
    end
    if (mgr_req.ar_valid && mgr_rsp.ar_ready && is_device(
            longint'(mgr_req.ar.addr)
        ) && pair_of(
            longint'(mgr_req.ar.addr)
        ) == 0)
      head_mgr_ars.push_back(mgr_req.ar);
    if (mgr_req.aw_valid && mgr_rsp.aw_ready) head_mgr_aws.push_back(mgr_req.aw);
    if (mgr_req.w_valid && mgr_rsp.w_ready) head_mgr_w.push_back(mgr_req.w);
    while (head_mgr_aws.size() > 0 && head_mgr_w.size() > 0) begin
      head_write_t write;
      axi_w_t beat;
      beat = head_mgr_w.pop_front();
      write.addr = head_beat_addr(
        longint'(head_mgr_aws[0].addr),
        int'(head_mgr_aws[0].len),
        head_mgr_aws[0].burst,
        head_mgr_beat
      );
      write.data = beat.data;
      write.strb = beat.strb;
      head_mgr_writes.push_back(write);
      if (beat.last) begin
        void'(head_mgr_aws.pop_front());
        head_mgr_beat = 0;
      end else begin
        head_mgr_beat++;
      end
    end
  end
end

// trace position of the n-th record of a kind, or -1
function automatic longint signed head_find(rec_kind_e kind, int unsigned nth, bit device = 0);
  int unsigned seen;
  seen = 0;
  for (int unsigned i = 0; i < traces[0].n; i++) begin
    if (traces[0].recs[i].kind != kind || is_device(traces[0].recs[i].addr) != device) continue;
    if (seen == nth) return longint'(i);
    seen++;
  end
  return -1;
endfunction

function automatic shaped_read_t head_shape(longint unsigned index, longint unsigned addr,
                                            int unsigned len, axi_burst_e burst);
  shaped_read_t shape;
  shape.index = index;
  shape.replace = 1;
  shape.resp = RespOkay;
  shape.ar = '0;
  shape.ar.addr = addr_t'(addr);
  shape.ar.len = 8'(len);
  shape.ar.size = 3'd4;
  shape.ar.burst = burst;
  shape.ar.cache = 4'b0011;
  return shape;
endfunction

function automatic string head_offsets(longint unsigned beats[$]);
  string text;
  text = "";
  foreach (beats[k]) text = {text, $sformatf("%s0x%02h", k == 0 ? "" : " ", beats[k] & 8'h3f)};
  return text;
endfunction

// device reads of wrap bursts at counts 10 and 20, 2 beats from line offset 0x10 and 4 beats
// from 0x30: the manager port issues each with the core's burst, address, size and length
// (Manager port, Reads), so the device sees the beats of the wrap window in wrap order, and
// both cores get those registers
task automatic io_dev_wrap_test();
  longint signed index[2];
  shaped_read_t shape[2];
  longint unsigned want_seen[$];
  select_pairs("io_head_wrap", 1);
  budget[0] = 30;
  io_prepare();
  devices.regs_on = 1;
  dev_values_free = 1;
  refs[0].io.spike_values = 0;
  for (int k = 0; k < 2; k++) begin
    index[k] = head_find(KindLoad, k, 1);
    if (index[k] < 0) begin
      fail($sformatf("test setup: program has no device read %0d", k));
      return;
    end
    shape[k] =
        head_shape(index[k], traces[0].recs[index[k]].addr & ~longint'(15), 2 * k + 1, BurstWrap);
    shaped_reads[0].push_back(shape[k]);
    $display("device read %0d at count %0d: WRAP len %0d size 4 at 0x%0h", k, index[k],
             shape[k].ar.len, shape[k].ar.addr);
    for (int b = 0; b <= shape[k].ar.len; b++)
    want_seen.push_back(head_beat_addr(longint'(shape[k].ar.addr), shape[k].ar.len, BurstWrap, b));
  end
  head_watch = 1;
  io_start();
  io_finish();
  head_watch = 0;

  // manager port requests
  if (head_mgr_ars.size() != 2)
    fail($sformatf("%0d manager reads of pair 0, expected the 2 device reads", head_mgr_ars.size()
         ));
  for (int k = 0; k < 2 && k < head_mgr_ars.size(); k++) begin
    mgr_ax_t ar;
    ar = head_mgr_ars[k];
    if (ar.burst != BurstWrap || ar.addr != shape[k].ar.addr || ar.size != 3'd4 ||
        ar.len != shape[k].ar.len)
      fail($sformatf(
           "device read %0d issued as %s len %0d size %0d at 0x%0h, the core presented WRAP len %0d size 4 at 0x%0h",
           k,
           ar.burst == BurstWrap ? "WRAP" : (ar.burst == BurstIncr ? "INCR" : "FIXED"),
           ar.len,
           ar.size,
           ar.addr,
           shape[k].ar.len,
           shape[k].ar.addr
           ));
  end

  // the device's view
  begin
    string seen, want;
    seen = head_offsets(devices.regs_seen[0]);
    want = head_offsets(want_seen);
    $display("device line offsets read: %s, expected %s", seen, want);
    if (devices.regs_seen[0].size() != want_seen.size())
      fail($sformatf(
           "device saw %0d beats (%s), expected %0d (%s)",
           devices.regs_seen[0].size(),
           seen,
           want_seen.size(),
           want
           ));
    else
      foreach (want_seen[b])
      if (devices.regs_seen[0][b] != want_seen[b]) begin
        fail($sformatf("device saw line offsets %s, expected %s", seen, want));
        break;
      end
  end

  // the cores' view
  for (int c = 0; c < 2; c++) begin
    int unsigned read;
    read = 0;
    foreach (head_reads[c][r]) begin
      int unsigned beat;
      if (!is_device(head_reads[c][r].addr)) continue;
      if (read >= 2) begin
        fail($sformatf("core %0d presented a third device read", c));
        break;
      end
      if (head_reads[c][r].beats != int'(shape[read].ar.len) + 1)
        fail($sformatf(
             "core %0d device read %0d got %0d beats, expected %0d",
             c,
             read,
             head_reads[c][r].beats,
             shape[read].ar.len + 1
             ));
      beat = 0;
      foreach (head_beats[c][b]) begin
        logic [DataW-1:0] want;
        longint unsigned at;
        if (head_beats[c][b].read != r) continue;
        at   = head_beat_addr(longint'(shape[read].ar.addr), shape[read].ar.len, BurstWrap, beat);
        want = devices.register_beat(at);
        if (head_beats[c][b].resp != RespOkay || head_beats[c][b].data != want)
          fail($sformatf(
               "core %0d device read %0d beat %0d got %s 0x%032h, expected OKAY with the register beat at line offset 0x%02h, 0x%032h",
               c,
               read,
               beat,
               head_beats[c][b].resp.name(),
               head_beats[c][b].data,
               at & 8'h3f,
               want
               ));
        beat++;
      end
      read++;
    end
    if (read != 2) fail($sformatf("core %0d presented %0d device reads, expected 2", c, read));
  end
  if (refs[0].rollbacks != 0) fail($sformatf("pair 0 rolled back %0d times", refs[0].rollbacks));
endtask

// a load of a private line presented behind a held shared load-reserved (count 60 and 63,
// budget 100): the load-reserved issues after the commit of the epoch in front of it and is
// answered EXOKAY with the line's data, and then the load is answered (Interrupts, Delivery;
// Atomics; IDs and order)
task automatic io_lr_read_behind_test();
  longint signed lr_index, load_index;
  int lr_read, load_read;
  longint unsigned start;
  select_pairs("io_head_lr", 1);
  budget[0] = 100;
  io_prepare();
  lr_index   = head_find(KindLr, 0);
  load_index = -1;
  for (longint signed i = lr_index + 1; lr_index >= 0 && i < traces[0].n && load_index < 0; i++)
    if (traces[0].recs[i].kind == KindLoad) load_index = i;
  if (lr_index < 0 || load_index < 0 || !is_shared(
          traces[0].recs[lr_index].addr
      ) || is_io_addr(
          traces[0].recs[load_index].addr
      ) || load_index - lr_index >= Lookahead) begin
    fail("test setup: program has no shared load-reserved with a private load close behind it");
    return;
  end
  shaped_reads[0].push_back(
      head_shape(load_index, traces[0].recs[load_index].addr & ~longint'(15), 0, BurstIncr));
  $display("load-reserved at count %0d of 0x%0h, 16-byte load at count %0d of 0x%0h", lr_index,
           traces[0].recs[lr_index].addr, load_index, traces[0].recs[load_index].addr & ~64'hf);
  head_watch = 1;
  io_start();

  // the main core's load-reserved and the read presented after it
  lr_read = -1;
  load_read = -1;
  start = cycle;
  while (cycle - start < 40000) begin
    @(posedge clk);
    foreach (head_reads[0][r]) begin
      if (lr_read < 0 && head_reads[0][r].lock) lr_read = r;
      else if (lr_read >= 0 && load_read < 0 && r > lr_read) load_read = r;
    end
    if (lr_read >= 0 && load_read >= 0) break;
    if (lr_read >= 0 && head_reads[0][lr_read].answered != 0) break;
  end
  if (lr_read < 0) begin
    fail("the main core's load-reserved was never accepted");
    return;
  end
  if (load_read < 0 && head_reads[0][lr_read].answered == 0) begin
    fail("the load-reserved was not answered within 40,000 cycles, with no read behind it");
    return;
  end
  if (load_read < 0 || (head_reads[0][lr_read].answered != 0 &&
                        head_reads[0][load_read].accepted > head_reads[0][lr_read].answered)) begin
    fail("test setup: the main core presented no read while the load-reserved was held");
    return;
  end
  $display("[%0d] load-reserved accepted at cycle %0d, the load at 0x%0h at cycle %0d", cycle,
           head_reads[0][lr_read].accepted, head_reads[0][load_read].addr,
           head_reads[0][load_read].accepted);

  start = head_reads[0][lr_read].accepted;
  while (cycle - start < HeadAnswerBound &&
         (head_reads[0][lr_read].answered == 0 || head_reads[0][load_read].answered == 0))
    @(posedge clk);
  if (head_reads[0][lr_read].answered == 0 || head_reads[0][load_read].answered == 0) begin
    fail($sformatf(
         "pair 0 hangs: %0d cycles after the load-reserved was accepted, the load-reserved is %s and the load %s",
         HeadAnswerBound,
         head_reads[0][lr_read].answered == 0 ? "unanswered" : "answered",
         head_reads[0][load_read].answered == 0 ? "unanswered" : "answered"
         ));
    dump_ports();
    dump_status();
    return;
  end
  $display("load-reserved answered %0d cycles after its acceptance, the load %0d",
           head_reads[0][lr_read].answered - start, head_reads[0][load_read].answered - start);
  if (head_reads[0][load_read].answered < head_reads[0][lr_read].answered)
    fail("the load was answered ahead of the older load-reserved");
  foreach (head_beats[0][b])
    if (head_beats[0][b].read == lr_read && head_beats[0][b].resp != RespExOkay)
      fail($sformatf("load-reserved answered %s, expected EXOKAY", head_beats[0][b].resp.name()));
  io_finish();
  head_watch = 0;

  // the line's data against the ISA simulator's read, and the load's by the core model
  if (!refs[0].io.first_resp.exists(lr_index))
    fail($sformatf("the load-reserved at count %0d reached no answer check", lr_index));
  if (refs[0].rollbacks != 0) fail($sformatf("pair 0 rolled back %0d times", refs[0].rollbacks));
endtask

// load-reserveds of line X at count 40 and of line Y of the other region kind at 50, then a
// store-conditional to X at 60 (+x=shared or private): the store-conditional pairs with the
// load-reserved of Y, so it answers OKAY and writes nothing (RISC-V A extension, and one
// reservation per pair under Atomics)
task automatic io_sc_pairing_test();
  string x_kind;
  longint signed first_lr, second_lr, sc_index;
  longint unsigned x_addr, y_addr, x_value, sc_value;
  int unsigned written;
  if (!$value$plusargs("x=%s", x_kind)) x_kind = "shared";
  select_pairs(x_kind == "private" ? "io_head_sc_private" : "io_head_sc_shared", 1);
  budget[0] = 100;
  io_prepare();
  first_lr  = head_find(KindLr, 0);
  second_lr = head_find(KindLr, 1);
  sc_index  = head_find(KindSc, 0);
  if (first_lr < 0 || second_lr < 0 || sc_index < 0) begin
    fail("test setup: program lacks two load-reserveds and a store-conditional");
    return;
  end
  x_addr = traces[0].recs[sc_index].addr;
  y_addr = traces[0].recs[second_lr].addr;
  if (traces[0].recs[first_lr].addr != x_addr || (x_addr >> LineOffW) == (y_addr >> LineOffW) ||
      is_shared(
          x_addr
      ) != (x_kind == "shared") || is_shared(
          y_addr
      ) == is_shared(
          x_addr
      )) begin
    fail("test setup: the load-reserveds are not of line X and of a line of the other kind");
    return;
  end
  if (traces[0].recs[sc_index].rdval == 0) begin
    fail("test setup: the ISA simulator's store-conditional succeeded");
    return;
  end

  // X at the end: the program's last store to it, else the loaded image
  x_value = io_word(x_addr);
  for (int unsigned i = 0; i < traces[0].n; i++)
    if (traces[0].recs[i].kind == KindStore && traces[0].recs[i].addr == x_addr)
      x_value = traces[0].recs[i].data;
  sc_value = traces[0].recs[sc_index].data;
  $display(
      "load-reserved at %0d of %s 0x%0h, at %0d of %s 0x%0h, store-conditional at %0d of 0x%0h",
      first_lr, is_shared(x_addr) ? "shared" : "private", x_addr, second_lr, is_shared(y_addr
      ) ? "shared" : "private", y_addr, sc_index, x_addr);
  head_watch = 1;
  io_start();
  io_finish();
  head_watch = 0;

  if (!refs[0].io.first_resp.exists(first_lr) || !refs[0].io.first_resp.exists(second_lr))
    fail("a load-reserved reached no answer check");
  if (!io_sc_result[0].exists(sc_index))
    fail($sformatf("the store-conditional at count %0d got no B", sc_index));
  else if (io_sc_result[0][sc_index] != RespOkay)
    fail($sformatf(
         "the store-conditional at count %0d to 0x%0h answered %s, expected OKAY: the load-reserved at %0d of 0x%0h is the most recent",
         sc_index,
         x_addr,
         io_sc_result[0][sc_index].name(),
         second_lr,
         y_addr
         ));

  // nothing of the store-conditional reaches the manager port or memory
  written = 0;
  foreach (head_mgr_writes[k]) begin
    head_write_t write;
    write = head_mgr_writes[k];
    if (write.addr != (x_addr & ~longint'(15))) continue;
    if (write.strb[int'(x_addr&15)+:8] != '0 && write.data[8*int'(x_addr&15)+:64] == sc_value)
      written++;
  end
  if (written != 0)
    fail($sformatf(
         "the failed store-conditional's data 0x%0h was drained to 0x%0h %0d times",
         sc_value,
         x_addr,
         written
         ));
  if (io_word(x_addr) != x_value)
    fail($sformatf(
         "memory at 0x%0h holds 0x%0h, the ISA simulator left 0x%0h",
         x_addr,
         io_word(
             x_addr
         ),
         x_value
         ));
endtask
