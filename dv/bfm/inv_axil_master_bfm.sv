// =============================================================================
// inv_axil_master_bfm.sv : AXI4-Lite master with blocking tasks
// =============================================================================

module inv_axil_master_bfm #(
    parameter int unsigned ADDR_W = 12
) (
    input  logic                clk_i,
    input  longint              cycle_i,
    output logic                awvalid_o,
    input  logic                awready_i,
    output logic   [ADDR_W-1:0] awaddr_o,
    output logic   [       2:0] awprot_o,
    output logic                wvalid_o,
    input  logic                wready_i,
    output logic   [      31:0] wdata_o,
    output logic   [       3:0] wstrb_o,
    input  logic                bvalid_i,
    output logic                bready_o,
    input  logic   [       1:0] bresp_i,
    output logic                arvalid_o,
    input  logic                arready_i,
    output logic   [ADDR_W-1:0] araddr_o,
    output logic   [       2:0] arprot_o,
    input  logic                rvalid_i,
    output logic                rready_o,
    input  logic   [      31:0] rdata_i,
    input  logic   [       1:0] rresp_i
);

  int unsigned errors;
  int unsigned writes;
  int unsigned reads;
  bit write_open;
  bit read_open;
  inv_model_pkg::inv_bus_req write_queue[$];
  inv_model_pkg::inv_bus_req read_queue[$];

  initial begin
    errors     = 0;
    writes     = 0;
    reads      = 0;
    write_open = 1'b0;
    read_open  = 1'b0;
    awvalid_o  = 1'b0;
    awaddr_o   = '0;
    awprot_o   = '0;
    wvalid_o   = 1'b0;
    wdata_o    = '0;
    wstrb_o    = '0;
    bready_o   = 1'b0;
    arvalid_o  = 1'b0;
    araddr_o   = '0;
    arprot_o   = '0;
    rready_o   = 1'b0;
  end

  // responses that no request asked for; the open flags change by
  // nonblocking assignment, so this check sees the state of the cycle before
  //
  // The first edge of the run is not checked. A flop behind a synchronized
  // reset whose synchronizer starts low sees no falling edge in simulation,
  // so it keeps its random start value until that edge clears it.
  bit first_edge = 1'b1;

  always @(posedge clk_i) begin
    if (bvalid_i && !write_open && !first_edge) begin
      errors++;
      $display("axil: ERROR cycle %0d: write response without a write", cycle_i);
    end
    if (rvalid_i && !read_open && !first_edge) begin
      errors++;
      $display("axil: ERROR cycle %0d: read response without a read", cycle_i);
    end
    first_edge = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Write channel
  // ---------------------------------------------------------------------------
  // Address and data are offered together. The access is accepted in the
  // cycle of the later handshake and done in the cycle of its response.
  initial begin
    forever begin
      inv_model_pkg::inv_bus_req req;
      bit aw_done;
      bit w_done;
      @(posedge clk_i);
      if (write_queue.size() != 0 && write_queue[0].start <= cycle_i + 1) begin
        req = write_queue.pop_front();
        req.offered = cycle_i + 1;
        write_open <= 1'b1;
        awvalid_o <= 1'b1;
        awaddr_o <= ADDR_W'(req.addr);
        awprot_o <= req.prot;
        wvalid_o <= 1'b1;
        wdata_o <= req.data;
        wstrb_o <= req.strb;
        bready_o <= 1'b1;
        aw_done = 1'b0;
        w_done  = 1'b0;
        do begin
          @(posedge clk_i);
          if (awvalid_o && awready_i) begin
            aw_done = 1'b1;
            awvalid_o <= 1'b0;
          end
          if (wvalid_o && wready_i) begin
            w_done = 1'b1;
            wvalid_o <= 1'b0;
          end
        end while (!(aw_done && w_done));
        req.accepted = cycle_i;
        do @(posedge clk_i); while (!bvalid_i);
        req.resp = bresp_i;
        req.done = cycle_i;
        bready_o <= 1'b0;
        writes++;
        write_open <= 1'b0;
        req.finished = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read channel
  // ---------------------------------------------------------------------------
  initial begin
    forever begin
      inv_model_pkg::inv_bus_req req;
      @(posedge clk_i);
      if (read_queue.size() != 0 && read_queue[0].start <= cycle_i + 1) begin
        req = read_queue.pop_front();
        req.offered = cycle_i + 1;
        read_open <= 1'b1;
        arvalid_o <= 1'b1;
        araddr_o  <= ADDR_W'(req.addr);
        arprot_o  <= req.prot;
        rready_o  <= 1'b1;
        do @(posedge clk_i); while (!arready_i);
        req.accepted = cycle_i;
        arvalid_o <= 1'b0;
        do @(posedge clk_i); while (!rvalid_i);
        req.data = rdata_i;
        req.resp = rresp_i;
        req.done = cycle_i;
        rready_o <= 1'b0;
        reads++;
        read_open <= 1'b0;
        req.finished = 1'b1;
      end
    end
  end

  function automatic bit idle();
    return write_queue.size() == 0 && read_queue.size() == 0 && !write_open && !read_open;
  endfunction

  // ---------------------------------------------------------------------------
  // Calls
  // ---------------------------------------------------------------------------
  // The wait for a response is a task of its own that is never inlined, so
  // that every call site shares one trigger instead of adding one of its own
  // to the scheduler.
  task automatic await_finished(input inv_model_pkg::inv_bus_req req);
    /* verilator no_inline_task */
    wait (req.finished);
  endtask

  task automatic write_timed(input logic [ADDR_W-1:0] addr, input logic [31:0] data,
                             output logic [1:0] resp, output longint accepted, output longint done);
    inv_model_pkg::inv_bus_req req;
    req = new(1'b1, 12'(addr), data);
    write_queue.push_back(req);
    await_finished(req);
    resp     = req.resp;
    accepted = req.accepted;
    done     = req.done;
  endtask

  task automatic write_resp(input logic [ADDR_W-1:0] addr, input logic [31:0] data,
                            output logic [1:0] resp);
    longint accepted;
    longint done;
    write_timed(addr, data, resp, accepted, done);
  endtask

  task automatic read_timed(input logic [ADDR_W-1:0] addr, output logic [31:0] data,
                            output logic [1:0] resp, output longint done);
    inv_model_pkg::inv_bus_req req;
    req = new(1'b0, 12'(addr), '0);
    read_queue.push_back(req);
    await_finished(req);
    data = req.data;
    resp = req.resp;
    done = req.done;
  endtask

  task automatic read_resp(input logic [ADDR_W-1:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    longint done;
    read_timed(addr, data, resp, done);
  endtask

  // accesses with the strobes, protection bits and address as given
  task automatic write_attr(input logic [ADDR_W-1:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, input logic [2:0] prot,
                            output logic [1:0] resp);
    inv_model_pkg::inv_bus_req req;
    req = new(1'b1, 12'(addr), data);
    req.strb = strb;
    req.prot = prot;
    write_queue.push_back(req);
    await_finished(req);
    resp = req.resp;
  endtask

  task automatic read_attr(input logic [ADDR_W-1:0] addr, input logic [2:0] prot,
                           output logic [31:0] data, output logic [1:0] resp);
    inv_model_pkg::inv_bus_req req;
    req = new(1'b0, 12'(addr), '0);
    req.prot = prot;
    read_queue.push_back(req);
    await_finished(req);
    data = req.data;
    resp = req.resp;
  endtask

  // accesses whose valid rises in a given cycle, or as soon as the channel
  // is free after it, returned with their timing
  task automatic write_from(input logic [ADDR_W-1:0] addr, input logic [31:0] data,
                            input longint start, output inv_model_pkg::inv_bus_req req);
    req = new(1'b1, 12'(addr), data);
    req.start = start;
    write_queue.push_back(req);
    await_finished(req);
  endtask

  task automatic read_from(input logic [ADDR_W-1:0] addr, input longint start,
                           output inv_model_pkg::inv_bus_req req);
    req = new(1'b0, 12'(addr), '0);
    req.start = start;
    read_queue.push_back(req);
    await_finished(req);
  endtask

endmodule
