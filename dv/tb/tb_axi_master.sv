// AXI4 DMA master of the doorbell port: sixteen channels on one set of AXI channels

module tb_axi_master
  import asu_pkg::*;
  import tb_pkg::*;
#(
  parameter int unsigned NumChannels = 16
) (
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

  typedef struct {
    dma_burst burst;
    int unsigned beat;
  } w_beat_t;

  // Requests waiting for their channel, in the order they were queued
  dma_burst aw_queue[$];
  w_beat_t w_queue[$];
  dma_burst ar_queue[$];

  // Bursts waiting for B or R, in AW and AR order
  dma_burst b_expect[$];
  dma_burst r_expect[$];

  // Knobs
  int unsigned b_ready_pct;
  int unsigned r_ready_pct;
  int unsigned w_valid_pct;
  int unsigned ax_valid_pct;

  // Statistics
  int unsigned transfers;
  int unsigned aw_transfers;
  int unsigned w_transfers;
  int unsigned ar_transfers;
  int unsigned b_transfers;
  int unsigned r_transfers;
  int unsigned bursts_lost;
  int unsigned b_stalled;
  int unsigned r_stalled;
  longint unsigned first_transfer_cycle;
  longint unsigned last_w_cycle;
  longint unsigned last_progress_cycle;
  int unsigned outstanding[NumChannels];

  axi_b_t b_held;
  axi_r_t r_held;
  bit b_waiting;
  bit r_waiting;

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
    w_valid_pct = 100;
    ax_valid_pct = 100;
    clear_statistics();
  end

  function automatic void clear_statistics();
    transfers = 0;
    aw_transfers = 0;
    w_transfers = 0;
    ar_transfers = 0;
    b_transfers = 0;
    r_transfers = 0;
    bursts_lost = 0;
    b_stalled = 0;
    r_stalled = 0;
    first_transfer_cycle = 0;
    last_w_cycle = 0;
    last_progress_cycle = env.cycle;
  endfunction

  function automatic axi_ax_t address(axi_id_t id, logic [AxiAddrWidth-1:0] addr,
                                      int unsigned beats, logic [2:0] size, logic [1:0] burst);
    axi_ax_t ax;
    ax = '0;
    ax.id = id;
    ax.addr = addr;
    ax.len = 8'(beats - 1);
    ax.size = size;
    ax.burst = axi_burst_e'(burst);
    ax.cache = 4'($urandom);
    ax.prot = 3'($urandom);
    ax.qos = 4'($urandom);
    return ax;
  endfunction

  // Queue a write burst. W beats follow in AW order and may go ahead of their AW.
  function automatic dma_burst write_burst(int channel, axi_id_t id, logic [AxiAddrWidth-1:0] addr,
                                           logic [2:0] size, logic [1:0] burst,
                                           logic [AxiDataWidth-1:0] data[$],
                                           logic [AxiStrbWidth-1:0] strb[$]);
    dma_burst b = dma.new_burst(channel, 1, address(id, addr, data.size(), size, burst), data, strb);
    aw_queue.push_back(b);
    for (int unsigned i = 0; i < data.size(); i++) w_queue.push_back('{burst: b, beat: i});
    b_expect.push_back(b);
    outstanding[channel]++;
    return b;
  endfunction

  function automatic dma_burst read_burst(int channel, axi_id_t id, logic [AxiAddrWidth-1:0] addr,
                                          int unsigned beats, logic [2:0] size, logic [1:0] burst);
    logic [AxiDataWidth-1:0] no_data[$];
    logic [AxiStrbWidth-1:0] no_strb[$];
    dma_burst b = dma.new_burst(channel, 0, address(id, addr, beats, size, burst), no_data, no_strb);
    ar_queue.push_back(b);
    r_expect.push_back(b);
    outstanding[channel]++;
    return b;
  endfunction

  // Strobes of a legal master: the lanes of each beat's own address
  function automatic logic [AxiStrbWidth-1:0] lanes(logic [AxiAddrWidth-1:0] addr, logic [2:0] size);
    if (size == 3'd3) return '1;
    return addr[2] ? 8'hf0 : 8'h0f;
  endfunction

  task automatic wait_done(dma_burst b, int unsigned timeout = 20_000);
    for (int unsigned n = 0; n < timeout && !b.done && !b.lost; n++) @(posedge clk_i);
    if (!b.done && !b.lost) env.error($sformatf("no %s for the %s", b.write ? "B" : "R", b.text()));
  endtask

  function automatic bit idle();
    return aw_queue.size() == 0 && w_queue.size() == 0 && ar_queue.size() == 0 &&
        b_expect.size() == 0 && r_expect.size() == 0;
  endfunction

  // Work is queued, the master is not holding anything back and no channel has
  // moved for more than limit cycles
  function automatic bit stuck(longint unsigned limit);
    if (idle() || b_ready_pct == 0 || r_ready_pct == 0 || w_valid_pct == 0 || ax_valid_pct == 0)
      return 0;
    return env.cycle - last_progress_cycle > limit;
  endfunction

  function automatic void complete(dma_burst b);
    if (outstanding[b.channel] > 0) outstanding[b.channel]--;
  endfunction

  function automatic void drop_all();
    foreach (b_expect[i]) b_expect[i].lost = 1;
    foreach (r_expect[i]) r_expect[i].lost = 1;
    bursts_lost += b_expect.size() + r_expect.size();
    aw_queue.delete();
    w_queue.delete();
    ar_queue.delete();
    b_expect.delete();
    r_expect.delete();
    foreach (outstanding[i]) outstanding[i] = 0;
    b_waiting = 0;
    r_waiting = 0;
  endfunction

  // A beat goes to the port once its AW and its W are both transferred
  function automatic void beat_sent(dma_burst b, int unsigned i);
    b.beat_sent[i] = 1;
    b.beats_sent++;
    if (b.aw_done) dma.write_beat(b, i, env.cycle);
  endfunction

  function automatic void aw_sent(dma_burst b);
    b.aw_done = 1;
    b.aw_cycle = env.cycle;
    foreach (b.beat_sent[i]) if (b.beat_sent[i]) dma.write_beat(b, i, env.cycle);
  endfunction

  function automatic void note_transfer();
    transfers++;
    last_progress_cycle = env.cycle;
    if (first_transfer_cycle == 0) first_transfer_cycle = env.cycle;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    string problem;
    dma_burst b;
    w_beat_t w;
    if (!rst_ni) begin
      aw_valid_o <= 1'b0;
      w_valid_o <= 1'b0;
      ar_valid_o <= 1'b0;
      b_ready_o <= 1'b0;
      r_ready_o <= 1'b0;
      drop_all();
      last_progress_cycle = env.cycle;
    end else begin
      if (idle()) last_progress_cycle = env.cycle;
      // Transfers of this edge
      if (aw_valid_o && aw_ready_i) begin
        aw_sent(aw_queue.pop_front());
        aw_transfers++;
        note_transfer();
      end
      if (w_valid_o && w_ready_i) begin
        w = w_queue.pop_front();
        beat_sent(w.burst, w.beat);
        w_transfers++;
        last_w_cycle = env.cycle;
        note_transfer();
      end
      if (ar_valid_o && ar_ready_i) begin
        dma.read_accepted(ar_queue.pop_front(), env.cycle);
        ar_transfers++;
        note_transfer();
      end

      // Responses, in AW and AR order
      if (b_valid_i && b_ready_o) begin
        b_transfers++;
        last_progress_cycle = env.cycle;
        b_waiting = 0;
        if (b_expect.size() == 0) begin
          env.error($sformatf("B with ID %0d and no write burst outstanding", b_i.id));
        end else begin
          b = b_expect.pop_front();
          dma.check_b(b, b_i, env.cycle, problem);
          if (problem != "") env.error(problem);
          complete(b);
        end
      end else if (b_valid_i) begin
        if (b_waiting && b_i != b_held) env.error("B changed while BVALID waited for BREADY");
        b_waiting = 1;
        b_held = b_i;
        b_stalled++;
      end
      if (r_valid_i && r_ready_o) begin
        r_transfers++;
        last_progress_cycle = env.cycle;
        r_waiting = 0;
        if (r_expect.size() == 0) begin
          env.error($sformatf("R with ID %0d and no read burst outstanding", r_i.id));
        end else begin
          b = r_expect[0];
          dma.check_r(b, r_i, env.cycle, problem);
          if (problem != "") env.error(problem);
          if (b.done) begin
            void'(r_expect.pop_front());
            complete(b);
          end
        end
      end else if (r_valid_i) begin
        if (r_waiting && r_i != r_held) env.error("R changed while RVALID waited for RREADY");
        r_waiting = 1;
        r_held = r_i;
        r_stalled++;
      end

      // Valid stays up until its transfer, and gaps are drawn only between transfers
      if (!aw_valid_o || aw_ready_i) begin
        aw_valid_o <= aw_queue.size() > 0 && $urandom_range(99) < ax_valid_pct;
        if (aw_queue.size() > 0) aw_o <= aw_queue[0].ax;
      end
      if (!w_valid_o || w_ready_i) begin
        w_valid_o <= w_queue.size() > 0 && $urandom_range(99) < w_valid_pct;
        if (w_queue.size() > 0)
          w_o <= '{data: w_queue[0].burst.data[w_queue[0].beat],
                   strb: w_queue[0].burst.strb[w_queue[0].beat],
                   last: w_queue[0].beat == w_queue[0].burst.beats() - 1};
      end
      if (!ar_valid_o || ar_ready_i) begin
        ar_valid_o <= ar_queue.size() > 0 && $urandom_range(99) < ax_valid_pct;
        if (ar_queue.size() > 0) ar_o <= ar_queue[0].ax;
      end
      b_ready_o <= $urandom_range(99) < b_ready_pct;
      r_ready_o <= $urandom_range(99) < r_ready_pct;
    end
  end

endmodule
