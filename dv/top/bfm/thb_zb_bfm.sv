// =============================================================================
// thb_zb_bfm.sv
// Depth back-end request, write and response driver
// =============================================================================

module thb_zb_bfm #(
    parameter int CLUSTER = 0
) (
    input  logic         clk,
    input  logic         rst_n,
    output logic         s_zb_valid,
    input  logic         s_zb_ready,
    output logic         s_zb_write,
    output logic [  1:0] s_zb_size,
    output logic [ 39:0] s_zb_addr,
    output logic [  5:0] s_zb_tag,
    output logic         s_zb_wvalid,
    input  logic         s_zb_wready,
    output logic [511:0] s_zb_wdata,
    output logic [ 63:0] s_zb_wstrb,
    output logic         s_zb_wlast,
    input  logic         s_zb_rsp_valid,
    output logic         s_zb_rsp_ready,
    input  logic [  5:0] s_zb_rsp_tag,
    input  logic         s_zb_rsp_write,
    input  logic [511:0] s_zb_rsp_data,
    input  logic [  1:0] s_zb_rsp_beat,
    input  logic         s_zb_rsp_last,
    input  logic         s_zb_rsp_err
);

  import thb_ref_pkg::*;

  localparam int TAGS = 64;

  typedef struct {
    int          uid;
    bit          write;
    int          size;
    addr_t       addr;
    block_t      data;
    block_mask_t strb;
  } zb_req_t;

  typedef struct {
    int     uid;
    chunk_t data;
    mask_t  strb;
    bit     last;
  } zb_beat_t;

  typedef struct {
    zb_req_t req;
    bit      req_done;
    int      beats_left;
    longint  t_req;
    longint  t_data;
    bit      reported;
    int      beats_seen;
    bit      rsp_err;
    block_t  rsp_data;
    int      rsp_beats;
  } zb_open_t;

  // ===========================================================================
  // State
  // ===========================================================================

  zb_req_t  queue               [   $];
  zb_beat_t beats               [   $];
  zb_req_t  driven;
  zb_beat_t beat_driven;
  bit       driving;
  bit       beat_driving;
  zb_open_t open                [int];
  int       tag_uid             [TAGS];
  bit       tag_busy            [TAGS];
  int       uid_tag             [int];

  block_t   result_data         [int];
  bit       result_err          [int];
  bit       result_done         [int];

  int       idle_pct = 0;
  int       w_idle_pct = 0;
  int       rsp_ready_pct = 100;

  longint   cycle = 0;
  longint   reads = 0;
  longint   writes = 0;
  bit       bad_response;
  string    bad_text;

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic int beats_of(int size);
    return (size == 3) ? 4 : ((size == 2) ? 2 : 1);
  endfunction

  // ===========================================================================
  // Requests
  // ===========================================================================

  // Data and strobes sit at their lanes of the 256-byte block image
  function automatic int send(bit write, int size, addr_t addr, block_t data, block_mask_t strb);
    zb_req_t r;
    addr_t base;
    int bytes;
    bytes   = zb_bytes(size);
    r.uid   = model.new_uid();
    r.write = write;
    r.size  = size;
    r.addr  = (addr / addr_t'(bytes)) * addr_t'(bytes);
    r.data  = data;
    r.strb  = '0;
    for (int i = 0; i < bytes; i++) r.strb[int'(r.addr[7:0])+i] = strb[int'(r.addr[7:0])+i];
    queue.push_back(r);
    if (write) begin
      for (int b = 0; b < beats_of(size); b++) begin
        zb_beat_t beat;
        int chunk;
        chunk = int'(r.addr[7:6]) + b;
        beat.uid = r.uid;
        beat.data = data[512*chunk+:512];
        beat.strb = r.strb[64*chunk+:64];
        beat.last = (b == beats_of(size) - 1);
        beats.push_back(beat);
      end
    end
    return r.uid;
  endfunction

  function automatic int read(int size, addr_t addr);
    return send(1'b0, size, addr, '0, '0);
  endfunction

  function automatic int write(int size, addr_t addr, block_t data, block_mask_t strb);
    return send(1'b1, size, addr, data, strb);
  endfunction

  task automatic wait_done(int uid);
    while (!result_done.exists(uid)) @(posedge clk);
  endtask

  function automatic bit idle();
    return (queue.size() == 0) && (beats.size() == 0) && !driving && !beat_driving &&
        (open.size() == 0);
  endfunction

  function automatic int free_tag();
    for (int i = 0; i < TAGS; i++) if (!tag_busy[i]) return i;
    return -1;
  endfunction

  // A request counts as accepted once it and every beat of a write are
  function automatic void try_report(int uid);
    zb_open_t o;
    o = open[uid];
    if (o.reported || !o.req_done || (o.beats_left != 0)) return;
    open[uid].reported = 1'b1;
    model.zb_accept(uid, CLUSTER, o.req.write, o.req.size, o.req.addr, o.req.data, o.req.strb,
                    (o.t_req > o.t_data) ? o.t_req : o.t_data);
  endfunction

  function automatic void fail(string text);
    if (!bad_response) bad_text = $sformatf("back end %0d: %s", CLUSTER, text);
    bad_response = 1'b1;
  endfunction

  // ===========================================================================
  // Channels
  // ===========================================================================

  // Requests queued during reset are driven before it ends
  bit in_reset = 1'b0;

  always @(posedge clk) begin
    int tag;
    if (!rst_n && !in_reset) begin
      queue.delete();
      beats.delete();
      open.delete();
      driving = 1'b0;
      beat_driving = 1'b0;
      foreach (tag_busy[t]) tag_busy[t] = 1'b0;
    end
    in_reset = !rst_n;

    if (!rst_n) begin
      s_zb_rsp_ready <= 1'b0;
    end else begin
      cycle++;

      // Request accepted
      if (driving && s_zb_ready) begin
        driving = 1'b0;
        if (!open.exists(driven.uid)) begin
          open[driven.uid].req = driven;
          open[driven.uid].beats_left = driven.write ? beats_of(driven.size) : 0;
          open[driven.uid].t_data = 0;
        end
        open[driven.uid].req_done = 1'b1;
        open[driven.uid].t_req = stamp();
        try_report(driven.uid);
      end

      // Write beat accepted, possibly ahead of its request
      if (beat_driving && s_zb_wready) begin
        int uid;
        beat_driving = 1'b0;
        uid = beat_driven.uid;
        if (!open.exists(uid)) begin
          open[uid].req_done   = 1'b0;
          open[uid].beats_left = 0;
          foreach (queue[i]) begin
            if (queue[i].uid == uid) begin
              open[uid].req = queue[i];
              open[uid].beats_left = beats_of(queue[i].size);
            end
          end
          if (driving && (driven.uid == uid)) begin
            open[uid].req = driven;
            open[uid].beats_left = beats_of(driven.size);
          end
        end
        open[uid].beats_left--;
        open[uid].t_data = stamp();
        try_report(uid);
      end

      // Response beats
      if (s_zb_rsp_valid && s_zb_rsp_ready) begin
        tag = int'(s_zb_rsp_tag);
        if (!tag_busy[tag]) begin
          fail($sformatf("response with tag %0d that is not outstanding", tag));
        end else begin
          int uid;
          zb_open_t o;
          uid = tag_uid[tag];
          o   = open[uid];
          if (s_zb_rsp_write != o.req.write) fail($sformatf("response kind wrong on tag %0d", tag));
          if (o.req.write) begin
            if (!o.reported) fail($sformatf("write acknowledged before its data, tag %0d", tag));
            finish(uid, tag, s_zb_rsp_err, '0);
            writes++;
          end else begin
            int chunk;
            int first;
            chunk = int'(s_zb_rsp_beat);
            first = int'(o.req.addr[7:6]);
            if ((chunk < first) || (chunk >= first + beats_of(
                    o.req.size
                )) || o.beats_seen[chunk]) begin
              fail($sformatf("beat %0d wrong for %010h size %0d", chunk, o.req.addr, o.req.size));
            end
            if ((o.req.size == 0) && (s_zb_rsp_data[256*(1-int'(o.req.addr[5]))+:256] != '0)) begin
              fail($sformatf("sector read of %010h has data in its other half", o.req.addr));
            end
            o.beats_seen[chunk] = 1'b1;
            o.rsp_beats++;
            o.rsp_err |= s_zb_rsp_err;
            o.rsp_data[512*chunk+:512] = s_zb_rsp_data;
            if (s_zb_rsp_last != (o.rsp_beats == beats_of(o.req.size))) begin
              fail($sformatf(
                   "last flag on beat %0d of %0d, tag %0d", o.rsp_beats, beats_of(o.req.size), tag
                   ));
            end
            open[uid] = o;
            if (o.rsp_beats == beats_of(o.req.size)) begin
              finish(uid, tag, o.rsp_err, o.rsp_data);
              reads++;
            end
          end
        end
      end
      s_zb_rsp_ready <= chance(rsp_ready_pct);
    end

    // Next request
    if (!driving && (queue.size() > 0) && !chance(idle_pct)) begin
      tag = free_tag();
      if (tag >= 0) begin
        driven = queue.pop_front();
        driving = 1'b1;
        tag_busy[tag] = 1'b1;
        tag_uid[tag] = driven.uid;
        uid_tag[driven.uid] = tag;
        if (!open.exists(driven.uid)) begin
          open[driven.uid].req = driven;
          open[driven.uid].beats_left = driven.write ? beats_of(driven.size) : 0;
          open[driven.uid].req_done = 1'b0;
          open[driven.uid].t_data = 0;
        end
        s_zb_valid <= 1'b1;
        s_zb_write <= driven.write;
        s_zb_size  <= 2'(driven.size);
        s_zb_addr  <= driven.addr;
        s_zb_tag   <= 6'(tag);
      end
    end
    if (!driving) s_zb_valid <= 1'b0;

    // Next write beat, in request order
    if (!beat_driving && (beats.size() > 0) && !chance(w_idle_pct)) begin
      beat_driven  = beats.pop_front();
      beat_driving = 1'b1;
      s_zb_wvalid <= 1'b1;
      s_zb_wdata  <= beat_driven.data;
      s_zb_wstrb  <= beat_driven.strb;
      s_zb_wlast  <= beat_driven.last;
    end
    if (!beat_driving) s_zb_wvalid <= 1'b0;
  end

  function automatic void finish(int uid, int tag, bit err, block_t data);
    tag_busy[tag] = 1'b0;
    result_data[uid] = data;
    result_err[uid] = err;
    result_done[uid] = 1'b1;
    open.delete(uid);
    model.zb_response(uid, err, data, stamp());
  endfunction

endmodule
