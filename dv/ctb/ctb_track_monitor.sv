module ctb_track_monitor
  import mfh_pkg::*;
#(
    parameter  int unsigned SLOTS      = DL_SLOTS,
    parameter  bit          WRITE_ROWS = 1'b1,
    parameter  int unsigned LANES_P    = LANES,
    parameter  int unsigned MAX_K_P    = MAX_K,
    parameter  int unsigned RE_W_P     = RE_W,
    parameter  int unsigned KS_W_P     = KS_W,
    localparam int unsigned LAYER_W_P  = $clog2(LANES_P),
    localparam int unsigned DATA_W_P   = LANES_P * RE_W_P
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input mfh_slot_state_e [    SLOTS-1:0] slot_state_i,
    input logic                            wr_valid_i,
    input logic            [          1:0] wr_slot_i,
    input logic            [LAYER_W_P-1:0] wr_layer_i,
    input logic signed     [   KS_W_P-1:0] wr_k_i,
    input logic            [  LANES_P-1:0] wr_lane_en_i,
    input logic            [ DATA_W_P-1:0] wr_data_i,
    input logic                            wr_discard_i,
    input logic                            rd_valid_i,
    input logic                            rd_ready_i,
    input logic            [          1:0] rd_slot_i,
    input logic            [LAYER_W_P-1:0] rd_layer_i,
    input logic signed     [   KS_W_P-1:0] rd_k_i,
    input logic            [ DATA_W_P-1:0] rd_data_i,
    input logic                            rd_data_valid_i,
    input logic                            rd_data_ready_i,
    input logic                            rd_discard_i
);

  localparam mfh_slot_state_e FILL_STATE = WRITE_ROWS ? SLOT_RECEIVING : SLOT_FILLING;
  localparam mfh_slot_state_e DRAIN_STATE = WRITE_ROWS ? SLOT_PLAYING : SLOT_FULL;

  // Reads of a tracked element from its own slot, per tracker
  logic [  LANES_P-1:0][31:0] checked;
  logic [  LANES_P-1:0][31:0] checked_written;

  // REACH OF THE TRAFFIC
  // Highest layer and RE written since the start. Elements are drawn below
  // them, so that a small carrier still gets tracked elements.
  logic [LAYER_W_P-1:0]       reach_layer_q;
  logic [   KS_W_P-1:0]       reach_k_q;
  int                         write_layer;
  int                         write_k;

  always_comb begin
    write_layer = 0;
    write_k     = int'(wr_k_i);
    if (WRITE_ROWS) begin
      write_layer = int'(wr_layer_i);
      write_k     = int'(wr_k_i) + LANES_P - 1;
    end else begin
      for (int lane = 0; lane < LANES_P; lane++) if (wr_lane_en_i[lane]) write_layer = lane;
    end
    if (write_k >= int'(MAX_K_P)) write_k = int'(MAX_K_P) - 1;
  end

  initial begin
    reach_layer_q = '0;
    reach_k_q     = '0;
  end

  always @(posedge clk_i) begin
    if (wr_valid_i && (wr_lane_en_i != '0)) begin
      if (write_layer > int'(reach_layer_q)) reach_layer_q <= LAYER_W_P'(write_layer);
      if (write_k > int'(reach_k_q)) reach_k_q <= KS_W_P'(write_k);
    end
  end

  // ONE TRACKED ELEMENT PER BANK
  // Each tracker keeps a random slot from reset and takes a new random
  // element of its bank before every turn of that slot. It changes only
  // while no write to the slot is on its way to the banks, because a write
  // in flight was matched against the old element.
  for (genvar bank = 0; bank < LANES_P; bank++) begin : g_track
    logic [          1:0] slot_q;
    logic [LAYER_W_P-1:0] layer_q;
    logic [   KS_W_P-1:0] k_q;
    logic [          1:0] recent_write_q;
    logic                 fresh_q;  // element already taken for the next turn
    logic                 write_now;
    logic                 owned;

    assign write_now = wr_valid_i && (wr_slot_i == slot_q);
    assign owned     = slot_state_i[slot_q] inside {FILL_STATE, DRAIN_STATE};

    // A layer at random, then a random row word, with k in this bank
    function automatic logic [LAYER_W_P+KS_W_P-1:0] random_element();
      int layer;
      int k;
      layer = int'($urandom % (int'(reach_layer_q) + 1));
      k = int'($urandom % (int'(reach_k_q) / LANES_P + 1)) * LANES_P
          + (bank - layer + LANES_P) % LANES_P;
      if (k > int'(reach_k_q) && k >= LANES_P) k -= LANES_P;
      return {LAYER_W_P'(layer), KS_W_P'(k)};
    endfunction

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_q         <= 2'($urandom % SLOTS);
        recent_write_q <= '0;
        fresh_q        <= 1'b1;
        {layer_q, k_q} <= random_element();
      end else begin
        recent_write_q <= {recent_write_q[0], write_now};
        if (owned) begin
          fresh_q <= 1'b0;
        end else if (!fresh_q && !write_now && recent_write_q == '0) begin
          fresh_q        <= 1'b1;
          {layer_q, k_q} <= random_element();
        end
      end
    end

    ctb_track_checker #(
        .SLOTS     (SLOTS),
        .WRITE_ROWS(WRITE_ROWS),
        .LANES_P   (LANES_P),
        .RE_W_P    (RE_W_P),
        .KS_W_P    (KS_W_P)
    ) u_check (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .slot_state_i   (slot_state_i),
        .wr_valid_i     (wr_valid_i),
        .wr_slot_i      (wr_slot_i),
        .wr_layer_i     (wr_layer_i),
        .wr_k_i         (wr_k_i),
        .wr_lane_en_i   (wr_lane_en_i),
        .wr_data_i      (wr_data_i),
        .wr_discard_i   (wr_discard_i),
        .rd_valid_i     (rd_valid_i),
        .rd_ready_i     (rd_ready_i),
        .rd_slot_i      (rd_slot_i),
        .rd_layer_i     (rd_layer_i),
        .rd_k_i         (rd_k_i),
        .rd_data_i      (rd_data_i),
        .rd_data_valid_i(rd_data_valid_i),
        .rd_data_ready_i(rd_data_ready_i),
        .rd_discard_i   (rd_discard_i),
        .track_slot_i   (slot_q),
        .track_layer_i  (layer_q),
        .track_k_i      (k_q)
    );

    initial begin
      checked[bank]         = '0;
      checked_written[bank] = '0;
    end

    always @(posedge clk_i) begin
      if (rst_ni && u_check.head_owned) begin
        checked[bank] <= checked[bank] + 1;
        if (u_check.head.written) checked_written[bank] <= checked_written[bank] + 1;
      end
    end
  end

  longint total;
  longint total_written;

  final begin
    total         = 0;
    total_written = 0;
    for (int bank = 0; bank < LANES_P; bank++) begin
      total += longint'(checked[bank]);
      total_written += longint'(checked_written[bank]);
    end
    $display("ctb element tracking %m: %0d reads of tracked elements checked, %0d after a write",
             total, total_written);
  end

endmodule
