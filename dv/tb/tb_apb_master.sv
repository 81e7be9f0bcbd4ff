// APB4 requester: transfers queued by tasks and run by one clocked process

module tb_apb_master
  import asu_pkg::*;
  import tb_pkg::*;
(
  input  logic     clk_i,
  output apb_req_t apb_o,
  input  apb_rsp_t apb_i
);

  localparam int unsigned MaxWaitStates = 4000;

  typedef struct {
    logic write;
    logic [ApbAddrWidth-1:0] addr;
    logic [ApbDataWidth-1:0] wdata;
    logic [ApbDataWidth/8-1:0] strb;
  } command_t;

  typedef struct {
    logic [ApbDataWidth-1:0] rdata;
    logic slverr;
  } result_t;

  command_t commands[$];
  result_t results[int unsigned];
  int unsigned issued;
  int unsigned completed;
  int unsigned last_wait_states;
  int unsigned waits;
  bit finished;

  initial begin
    apb_o = '0;
    issued = 0;
    completed = 0;
    last_wait_states = 0;
    waits = 0;
    finished = 0;
  end

  // The pins change on the falling edge and PREADY is sampled at the rising edge, so
  // the requester never races the design's own updates. A new setup phase may follow
  // an access phase directly.
  always @(negedge clk_i) begin
    apb_req_t request;
    request = apb_o;
    if (finished) begin
      request = '0;
      finished = 0;
    end
    if (!request.psel && commands.size() > 0) begin
      request.psel = 1'b1;
      request.penable = 1'b0;
      request.pwrite = commands[0].write;
      request.paddr = commands[0].addr;
      request.pwdata = commands[0].write ? commands[0].wdata : ApbDataWidth'($urandom);
      request.pstrb = commands[0].write ? commands[0].strb : '0;
      request.pprot = 3'($urandom);
      waits = 0;
    end else if (request.psel && !request.penable) begin
      request.penable = 1'b1;
    end
    apb_o = request;
  end

  always @(posedge clk_i) begin
    if (apb_o.psel && apb_o.penable && !finished) begin
      if (apb_i.pready || waits == MaxWaitStates) begin
        if (!apb_i.pready)
          env.error($sformatf("APB %s of %03h never completed", apb_o.pwrite ? "write" : "read",
                              apb_o.paddr));
        completed++;
        results[completed] = '{apb_i.prdata, apb_i.pslverr};
        last_wait_states = waits;
        void'(commands.pop_front());
        finished = 1;
      end else begin
        waits++;
      end
    end
  end

  // Queue one transfer and wait for its end
  task automatic transfer(input logic write, input logic [ApbAddrWidth-1:0] addr,
                          input logic [ApbDataWidth-1:0] wdata,
                          input logic [ApbDataWidth/8-1:0] strb,
                          output logic [ApbDataWidth-1:0] rdata, output logic slverr);
    int unsigned ticket = ++issued;
    commands.push_back('{write, addr, wdata, strb});
    while (!results.exists(ticket)) @(posedge clk_i);
    rdata = results[ticket].rdata;
    slverr = results[ticket].slverr;
    results.delete(ticket);
  endtask

  // The same transfer in two steps, for a caller that waits on its own
  function automatic int unsigned issue(input logic write, input logic [ApbAddrWidth-1:0] addr,
                                        input logic [ApbDataWidth-1:0] wdata,
                                        input logic [ApbDataWidth/8-1:0] strb);
    commands.push_back('{write, addr, wdata, strb});
    return ++issued;
  endfunction

  function automatic bit take_result(input int unsigned ticket, output logic [ApbDataWidth-1:0] rdata,
                                     output logic slverr);
    rdata = '0;
    slverr = 1'b0;
    if (!results.exists(ticket)) return 0;
    rdata = results[ticket].rdata;
    slverr = results[ticket].slverr;
    results.delete(ticket);
    return 1;
  endfunction

  task automatic write(input logic [ApbAddrWidth-1:0] addr, input logic [ApbDataWidth-1:0] data,
                       input logic [ApbDataWidth/8-1:0] strb, output logic slverr);
    logic [ApbDataWidth-1:0] unused;
    transfer(1'b1, addr, data, strb, unused, slverr);
  endtask

  task automatic read(input logic [ApbAddrWidth-1:0] addr, output logic [ApbDataWidth-1:0] data,
                      output logic slverr);
    transfer(1'b0, addr, '0, '0, data, slverr);
  endtask

endmodule
