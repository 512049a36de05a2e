// =============================================================================
// thb_apb_bfm.sv
// APB4 register host
// =============================================================================

module thb_apb_bfm (
    input  logic        clk,
    input  logic        rst_n,
    output logic        s_apb_psel,
    output logic        s_apb_penable,
    output logic        s_apb_pwrite,
    output logic [15:0] s_apb_paddr,
    output logic [31:0] s_apb_pwdata,
    output logic [ 3:0] s_apb_pstrb,
    output logic [ 2:0] s_apb_pprot,
    input  logic        s_apb_pready,
    input  logic [31:0] s_apb_prdata,
    input  logic        s_apb_pslverr
);

  typedef struct {
    int          id;
    bit          write;
    logic [15:0] addr;
    logic [31:0] wdata;
    logic [3:0]  strb;
  } apb_req_t;

  apb_req_t        queue           [$];
  apb_req_t        current;
  bit              busy;
  bit              access;
  int              next_id;
  logic     [31:0] result_data     [int];
  bit              result_err      [int];
  bit              result_done     [int];

  // Errors seen by the host
  int              wait_states = 0;
  bit              bad_access;
  string           bad_text;

  initial begin
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite = 1'b0;
    s_apb_paddr = '0;
    s_apb_pwdata = '0;
    s_apb_pstrb = '0;
    s_apb_pprot = '0;
  end

  // Setup phase, then access phase until PREADY. A transfer queued during
  // reset has its setup phase in the first cycle after reset.
  always @(posedge clk) begin
    if (busy && access) begin
      if (s_apb_pready) begin
        result_data[current.id] = s_apb_prdata;
        result_err[current.id] = s_apb_pslverr;
        result_done[current.id] = 1'b1;
        busy = 1'b0;
        access = 1'b0;
        s_apb_psel <= 1'b0;
        s_apb_penable <= 1'b0;
      end else if (rst_n) begin
        wait_states++;
        if (!bad_access)
          bad_text = $sformatf("PREADY low in the access phase at %04h", current.addr);
        bad_access = 1'b1;
      end
    end else if (busy) begin
      access = 1'b1;
      s_apb_penable <= 1'b1;
    end
    if (!busy && (queue.size() > 0)) begin
      current = queue.pop_front();
      busy = 1'b1;
      s_apb_psel <= 1'b1;
      s_apb_penable <= 1'b0;
      s_apb_pwrite <= current.write;
      s_apb_paddr <= current.addr;
      s_apb_pwdata <= current.write ? current.wdata : $urandom;
      s_apb_pstrb <= current.write ? current.strb : 4'b0000;
      s_apb_pprot <= 3'($urandom_range(7));
    end
  end

  function automatic int post(bit write, logic [15:0] addr, logic [31:0] wdata, logic [3:0] strb);
    apb_req_t r;
    next_id++;
    r.id = next_id;
    r.write = write;
    r.addr = addr;
    r.wdata = wdata;
    r.strb = strb;
    queue.push_back(r);
    return r.id;
  endfunction

  task automatic finish(int id, output logic [31:0] rdata, output bit slverr);
    while (!result_done.exists(id)) @(posedge clk);
    rdata  = result_data[id];
    slverr = result_err[id];
    result_done.delete(id);
    result_data.delete(id);
    result_err.delete(id);
  endtask

  task automatic write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF,
                       output bit slverr);
    logic [31:0] unused;
    finish(post(1'b1, addr, data, strb), unused, slverr);
  endtask

  task automatic read(logic [15:0] addr, output logic [31:0] data, output bit slverr);
    finish(post(1'b0, addr, '0, '0), data, slverr);
  endtask

endmodule
