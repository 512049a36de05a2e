// =============================================================================
// thb_core_bfm.sv
// Shader cluster request and response driver
// =============================================================================

module thb_core_bfm #(
    parameter int CLUSTER = 0
) (
    input  logic         clk,
    input  logic         rst_n,
    output logic         s_core_valid,
    input  logic         s_core_ready,
    output logic [  1:0] s_core_op,
    output logic [  1:0] s_core_scope,
    output logic [  1:0] s_core_sem,
    output logic [  1:0] s_core_mtype,
    output logic [  5:0] s_core_wave,
    output logic [  8:0] s_core_tag,
    output logic [ 39:0] s_core_addr,
    output logic [ 63:0] s_core_mask,
    output logic [511:0] s_core_wdata,
    output logic [  3:0] s_core_amo_op,
    output logic         s_core_amo_size,
    output logic [ 63:0] s_core_amo_cmp,
    input  logic         s_core_rsp_valid,
    output logic         s_core_rsp_ready,
    input  logic [  8:0] s_core_rsp_tag,
    input  logic [511:0] s_core_rsp_data,
    input  logic         s_core_rsp_err
);

  import thb_ref_pkg::*;

  localparam int TAGS = 512;

  typedef struct {
    int          uid;
    int          op;
    int          scope;
    int          sem;
    int          mtype;
    int          wave;
    addr_t       addr;
    mask_t       mask;
    chunk_t      wdata;
    int          amo_op;
    int          amo_size;
    logic [63:0] amo_cmp;
  } core_req_t;

  // ===========================================================================
  // State
  // ===========================================================================

  core_req_t queue               [    $];
  core_req_t driven;
  bit        driving;
  bit        wave_blocked        [WAVES];
  bit        tag_busy            [ TAGS];
  core_req_t tag_req             [ TAGS];
  int        free_tags;

  chunk_t    result_data         [int];
  bit        result_err          [int];
  bit        result_done         [int];
  longint    result_latency      [int];
  longint    first_valid         [int];

  // Knobs
  int        idle_pct = 0;
  int        rsp_ready_pct = 100;

  // Statistics
  longint    cycle = 0;
  longint    accepted = 0;
  longint    responses = 0;
  longint    response_bytes = 0;
  longint    load_responses = 0;
  longint    dropped = 0;
  bit        bad_response;
  string     bad_text;

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // ===========================================================================
  // Requests
  // ===========================================================================

  function automatic int send(int op, int scope, int sem, int mtype, int wave, addr_t addr,
                              mask_t mask, chunk_t wdata, int amo_op = 0, int amo_size = 0,
                              logic [63:0] amo_cmp = 0);
    core_req_t r;
    r.uid = model.new_uid();
    r.op = op;
    r.scope = scope;
    r.sem = sem;
    r.mtype = mtype;
    r.wave = wave;
    r.addr = (op == OP_ATOMIC) ? addr : ((op == OP_FENCE) ? addr : (addr >> 6) << 6);
    r.mask = mask;
    r.wdata = wdata;
    r.amo_op = amo_op;
    r.amo_size = amo_size;
    r.amo_cmp = amo_cmp;
    queue.push_back(r);
    return r.uid;
  endfunction

  function automatic int load(int wave, addr_t addr, int mtype, int scope = SCOPE_AGENT,
                              int sem = 0);
    return send(OP_LOAD, scope, sem, mtype, wave, addr, '1, '0);
  endfunction

  function automatic int store(int wave, addr_t addr, mask_t mask, chunk_t data, int mtype,
                               int scope = SCOPE_WG, int sem = 0);
    return send(OP_STORE, scope, sem, mtype, wave, addr, mask, data);
  endfunction

  // Word store at the word's own lanes
  function automatic int store_word(int wave, addr_t addr, logic [63:0] value, int bytes, int mtype,
                                    int scope = SCOPE_WG, int sem = 0);
    mask_t  mask;
    chunk_t data;
    mask = '0;
    data = '0;
    for (int i = 0; i < bytes; i++) begin
      mask[int'(addr[5:0])+i] = 1'b1;
      data[8*(int'(addr[5:0])+i)+:8] = value[8*i+:8];
    end
    return send(OP_STORE, scope, sem, mtype, wave, addr, mask, data);
  endfunction

  function automatic int atomic(int wave, addr_t addr, int amo_op, int amo_size,
                                logic [63:0] operand, logic [63:0] cmp, int mtype,
                                int scope = SCOPE_AGENT, int sem = 0);
    chunk_t data;
    data = '0;
    for (int i = 0; i < (amo_size ? 8 : 4); i++) begin
      data[8*(int'(addr[5:0])+i)+:8] = operand[8*i+:8];
    end
    return send(OP_ATOMIC, scope, sem, mtype, wave, addr, '0, data, amo_op, amo_size, cmp);
  endfunction

  function automatic int fence(int wave, int scope, int sem);
    return send(OP_FENCE, scope, sem, MTYPE_AGENT, wave, '0, '0, '0);
  endfunction

  task automatic wait_done(int uid);
    while (!result_done.exists(uid)) @(posedge clk);
  endtask

  // Word at the request's own lanes
  function automatic logic [63:0] word_of(int uid, addr_t addr, int bytes);
    logic [63:0] value;
    value = '0;
    for (int i = 0; i < bytes; i++) value[8*i+:8] = result_data[uid][8*(int'(addr[5:0])+i)+:8];
    return value;
  endfunction

  task automatic wait_idle();
    while ((queue.size() != 0) || driving || (free_tags != TAGS)) @(posedge clk);
  endtask

  function automatic bit idle();
    return (queue.size() == 0) && !driving && (free_tags == TAGS);
  endfunction

  // ===========================================================================
  // Request channel
  // ===========================================================================

  function automatic int pick();
    bit seen[WAVES];
    if (free_tags == 0) return -1;
    foreach (queue[i]) begin
      int w;
      w = queue[i].wave;
      if (!seen[w] && !wave_blocked[w]) return i;
      seen[w] = 1'b1;
    end
    return -1;
  endfunction

  function automatic int free_tag();
    int start;
    start = $urandom_range(TAGS - 1);
    for (int i = 0; i < TAGS; i++) begin
      if (!tag_busy[(start+i)%TAGS]) return (start + i) % TAGS;
    end
    return -1;
  endfunction

  // Requests queued during reset are driven before it ends, so an access can
  // be offered in the first cycle after reset.
  bit in_reset = 1'b0;

  always @(posedge clk) begin
    int index;
    int tag;
    if (!rst_n && !in_reset) begin
      dropped += queue.size();
      queue.delete();
      driving = 1'b0;
      foreach (wave_blocked[w]) wave_blocked[w] = 1'b0;
      foreach (tag_busy[t]) tag_busy[t] = 1'b0;
      free_tags = TAGS;
    end
    in_reset = !rst_n;

    if (!rst_n) begin
      s_core_rsp_ready <= 1'b0;
    end else begin
      cycle++;

      // Acceptance
      if (driving && s_core_ready) begin
        tag = int'(s_core_tag);
        model.core_accept(driven.uid, CLUSTER, driven.op, driven.scope, driven.sem, driven.mtype,
                          driven.wave, driven.addr, driven.mask, driven.wdata, driven.amo_op,
                          driven.amo_size, driven.amo_cmp, stamp());
        accepted++;
        if (has_response(driven.op, driven.sem)) begin
          tag_busy[tag]  = 1'b1;
          tag_req[tag]   = driven;
          if (blocks_wave(driven.op, driven.sem)) wave_blocked[driven.wave] = 1'b1;
        end else begin
          free_tags++;
          result_done[driven.uid] = 1'b1;
          result_err[driven.uid]  = 1'b0;
        end
        driving = 1'b0;
      end

      // Response
      if (s_core_rsp_valid && s_core_rsp_ready) begin
        tag = int'(s_core_rsp_tag);
        if (!tag_busy[tag]) begin
          bad_response = 1'b1;
          bad_text =
              $sformatf("cluster %0d: response with tag %0d that is not outstanding", CLUSTER, tag);
        end else begin
          core_req_t r;
          r = tag_req[tag];
          tag_busy[tag] = 1'b0;
          free_tags++;
          responses++;
          if (r.op == OP_LOAD) begin
            load_responses++;
            response_bytes += 64;
          end
          if (blocks_wave(r.op, r.sem)) wave_blocked[r.wave] = 1'b0;
          result_data[r.uid] = s_core_rsp_data;
          result_err[r.uid] = s_core_rsp_err;
          result_latency[r.uid] = cycle - first_valid[r.uid] - 1;
          result_done[r.uid] = 1'b1;
          model.core_response(r.uid, s_core_rsp_err, s_core_rsp_data, stamp());
        end
      end
      s_core_rsp_ready <= chance(rsp_ready_pct);
    end

    // Next request, held until accepted
    if (!driving && !chance(idle_pct)) begin
      index = pick();
      if (index >= 0) begin
        tag = free_tag();
        driven = queue[index];
        queue.delete(index);
        driving = 1'b1;
        free_tags--;
        first_valid[driven.uid] = cycle;
        s_core_valid <= 1'b1;
        s_core_op <= 2'(driven.op);
        s_core_scope <= 2'(driven.scope);
        s_core_sem <= 2'(driven.sem);
        s_core_mtype <= 2'(driven.mtype);
        s_core_wave <= 6'(driven.wave);
        s_core_tag <= 9'(tag);
        s_core_addr <= driven.addr;
        s_core_mask <= driven.mask;
        s_core_wdata <= driven.wdata;
        s_core_amo_op <= 4'(driven.amo_op);
        s_core_amo_size <= 1'(driven.amo_size);
        s_core_amo_cmp <= driven.amo_cmp;
      end
    end
    if (!driving) begin
      s_core_valid <= 1'b0;
      s_core_op <= 'x;
      s_core_addr <= 'x;
      s_core_tag <= 'x;
    end
  end

endmodule
