// AXI4 requester for the doorbell port: bursts on any ID, B and R collected per ID

module tb_axi_master
  import asu_pkg::*;
  import tb_pkg::*;
(
  input  logic    clk_i,
  input  logic    rst_ni,
  output logic    aw_valid_o,
  input  logic    aw_ready_i,
  output axi_ax_t aw_o,
  output logic    w_valid_o,
  input  logic    w_ready_i,
  output axi_w_t  w_o,
  input  logic    b_valid_i,
  output logic    b_ready_o,
  input  axi_b_t  b_i,
  output logic    ar_valid_o,
  input  logic    ar_ready_i,
  output axi_ax_t ar_o,
  input  logic    r_valid_i,
  output logic    r_ready_o,
  input  axi_r_t  r_i
);

  axi_ax_t aw_queue[$];
  axi_w_t w_queue[$];
  axi_ax_t ar_queue[$];
  axi_b_t b_seen[$];
  axi_r_t r_seen[$];
  int unsigned b_ready_pct;
  int unsigned r_ready_pct;
  int unsigned transfers;

  initial begin
    aw_valid_o = 1'b0;
    w_valid_o = 1'b0;
    ar_valid_o = 1'b0;
    b_ready_o = 1'b0;
    r_ready_o = 1'b0;
    aw_o = '0;
    w_o = '0;
    ar_o = '0;
    b_ready_pct = 100;
    r_ready_pct = 100;
    transfers = 0;
  end

  function automatic axi_ax_t address(axi_id_t id, logic [AxiAddrWidth-1:0] addr, int unsigned beats,
                                      logic [2:0] size, axi_burst_e burst);
    axi_ax_t ax = '0;
    ax.id = id;
    ax.addr = addr;
    ax.len = 8'(beats - 1);
    ax.size = size;
    ax.burst = burst;
    return ax;
  endfunction

  // Queue a write burst. Its data beats follow in AW order.
  function automatic void write_burst(axi_id_t id, logic [AxiAddrWidth-1:0] addr, logic [2:0] size,
                                      axi_burst_e burst, logic [AxiDataWidth-1:0] data[$],
                                      logic [AxiStrbWidth-1:0] strb[$]);
    axi_w_t w;
    aw_queue.push_back(address(id, addr, data.size(), size, burst));
    foreach (data[i]) begin
      w.data = data[i];
      w.strb = strb[i];
      w.last = i == data.size() - 1;
      w_queue.push_back(w);
    end
  endfunction

  function automatic void read_burst(axi_id_t id, logic [AxiAddrWidth-1:0] addr, int unsigned beats,
                                     logic [2:0] size, axi_burst_e burst);
    ar_queue.push_back(address(id, addr, beats, size, burst));
  endfunction

  // Wait for the write response of the oldest burst of an ID
  task automatic wait_b(axi_id_t id, int unsigned timeout, output axi_b_t b, output bit found);
    found = 0;
    for (int unsigned n = 0; n < timeout && !found; n++) begin
      foreach (b_seen[i]) begin
        if (b_seen[i].id == id) begin
          b = b_seen[i];
          b_seen.delete(i);
          found = 1;
          break;
        end
      end
      if (!found) @(posedge clk_i);
    end
  endtask

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_o <= 1'b0;
      w_valid_o <= 1'b0;
      ar_valid_o <= 1'b0;
      b_ready_o <= 1'b0;
      r_ready_o <= 1'b0;
      aw_queue.delete();
      w_queue.delete();
      ar_queue.delete();
    end else begin
      if (aw_valid_o && aw_ready_i) begin
        void'(aw_queue.pop_front());
        transfers++;
      end
      if (w_valid_o && w_ready_i) begin
        void'(w_queue.pop_front());
        transfers++;
      end
      if (ar_valid_o && ar_ready_i) begin
        void'(ar_queue.pop_front());
        transfers++;
      end
      if (b_valid_i && b_ready_o) b_seen.push_back(b_i);
      if (r_valid_i && r_ready_o) r_seen.push_back(r_i);

      aw_valid_o <= aw_queue.size() > 0;
      if (aw_queue.size() > 0) aw_o <= aw_queue[0];
      w_valid_o <= w_queue.size() > 0;
      if (w_queue.size() > 0) w_o <= w_queue[0];
      ar_valid_o <= ar_queue.size() > 0;
      if (ar_queue.size() > 0) ar_o <= ar_queue[0];
      b_ready_o <= $urandom_range(99) < b_ready_pct;
      r_ready_o <= $urandom_range(99) < r_ready_pct;
    end
  end

endmodule
