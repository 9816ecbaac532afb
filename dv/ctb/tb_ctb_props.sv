module tb_ctb_props;

  import mfh_pkg::*;

  parameter int unsigned SEED = 1;
  parameter int NOLOSS_CYCLES = 400_000;
  parameter int RESET_PERIOD = 4_000;

  localparam int SPAN = MAX_K + 32;  // row starts from -16 to MAX_K + 15
  localparam int SWEEP = LANES * SPAN;
  localparam int S_LANES = 4;
  localparam int S_MAX_K = 8;
  localparam int S_KS_W = 5;
  localparam int S_LAYER_W = 2;
  localparam int S_RE_W = 2;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  int errors;

  // Any assertion failure stops the run before a PASS line is printed

  // ADDRESS FUNCTIONS AT FULL SIZE
  logic [3:0][LAYER_W-1:0] layer;
  logic [3:0][KS_W-1:0]    k;
  logic [3:0][LANES-1:0]   lane_en;

  ctb_addr_props #(
      .LANES_P(LANES),
      .MAX_K_P(MAX_K),
      .KS_W_P (KS_W)
  ) u_addr_props (
      .clk_i    (clk),
      .layer_i  (layer),
      .k_i      (k),
      .lane_en_i(lane_en)
  );

  // DL ELEMENT TRACKING AT 4 BANKS, 4 LAYERS, 8 ELEMENTS
  logic                        rst_n;
  logic                        alloc;
  logic                        advance;
  logic        [          1:0] advance_slot;
  logic                        release_valid;
  logic        [          1:0] release_slot;
  logic                        abandon;
  logic                        wr_valid;
  logic        [          1:0] wr_slot;
  logic        [S_LAYER_W-1:0] wr_layer;
  logic signed [   S_KS_W-1:0] wr_k;
  logic        [  S_LANES-1:0] wr_lane_en;
  logic        [S_LANES*S_RE_W-1:0] wr_data;
  logic                        rd_valid;
  logic        [          1:0] rd_slot;
  logic signed [   S_KS_W-1:0] rd_k;
  logic                        rd_data_ready;
  logic        [          1:0] track_slot;
  logic        [S_LAYER_W-1:0] track_layer;
  logic        [   S_KS_W-1:0] track_k;

  ctb_dl_noloss #(
      .LANES_P(S_LANES),
      .MAX_K_P(S_MAX_K),
      .KS_W_P (S_KS_W),
      .RE_W_P (S_RE_W)
  ) u_noloss (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .alloc_i        (alloc),
      .advance_i      (advance),
      .advance_slot_i (advance_slot),
      .release_i      (release_valid),
      .release_slot_i (release_slot),
      .abandon_i      (abandon),
      .wr_valid_i     (wr_valid),
      .wr_slot_i      (wr_slot),
      .wr_layer_i     (wr_layer),
      .wr_k_i         (wr_k),
      .wr_lane_en_i   (wr_lane_en),
      .wr_data_i      (wr_data),
      .rd_valid_i     (rd_valid),
      .rd_slot_i      (rd_slot),
      .rd_k_i         (rd_k),
      .rd_data_ready_i(rd_data_ready),
      .track_slot_i   (track_slot),
      .track_layer_i  (track_layer),
      .track_k_i      (track_k)
  );

  // Reads of the tracked element with a written value, so the check is known to bite
  longint tracked_reads;
  longint beats;

  always @(posedge clk) begin
    if (rst_n && u_noloss.u_check.pop) begin
      beats++;
      if (u_noloss.u_check.head_owned && u_noloss.u_check.head.written) tracked_reads++;
    end
  end

  function automatic int random_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  initial begin
    void'($urandom(SEED));
    rst_n       = 1'b0;
    track_slot  = '0;
    track_layer = '0;
    track_k     = '0;

    // Every row placement of every layer and every column, with random
    // lane enables and a random second row and column alongside
    for (int c = 0; c < SWEEP; c++) begin
      layer[0] = LAYER_W'(c / SPAN);
      k[0]     = KS_W'(c % SPAN - 16);
      layer[1] = LAYER_W'($urandom);
      k[1]     = KS_W'(random_range(-40, MAX_K + 40));
      layer[2] = LAYER_W'($urandom);
      k[2]     = KS_W'(c % (MAX_K + 4) - 2);
      layer[3] = LAYER_W'($urandom);
      k[3]     = KS_W'(random_range(-40, MAX_K + 40));
      for (int a = 0; a < 4; a++) lane_en[a] = ($urandom % 4 == 0) ? LANES'($urandom) : '1;
      @(negedge clk);
    end
    $display("  address properties: %0d placements of every format checked", SWEEP);
    $display("PASS ctb_address_placements");

    // Random traffic with resets, a new tracked element after each
    for (int c = 0; c < NOLOSS_CYCLES; c++) begin
      if (c % RESET_PERIOD == 0) begin
        rst_n       = 1'b0;
        track_slot  = 2'($urandom % 3);
        track_layer = S_LAYER_W'($urandom);
        track_k     = S_KS_W'($urandom % S_MAX_K);
      end else begin
        rst_n = 1'b1;
      end
      alloc = ($urandom % 100) < 30;
      // Only a receiving slot may be advanced
      advance_slot = 2'($urandom % 3);
      advance = (($urandom % 100) < 20) && (u_noloss.slot_state[advance_slot] == SLOT_RECEIVING);
      release_valid = ($urandom % 100) < 4;
      release_slot = 2'($urandom % 3);
      abandon = ($urandom % 1000) < 3;
      wr_valid = ($urandom % 100) < 80;
      wr_slot = 2'($urandom % 3);
      wr_layer = S_LAYER_W'($urandom);
      wr_k = S_KS_W'(random_range(-4, S_MAX_K + 3));
      wr_lane_en = S_LANES'($urandom);
      wr_data = (S_LANES * S_RE_W)'($urandom);
      rd_valid      = ($urandom % 100) < 80;
      rd_slot       = 2'($urandom % 3);
      rd_k          = S_KS_W'(random_range(-2, S_MAX_K + 1));
      rd_data_ready = ($urandom % 100) < 70;
      @(negedge clk);
    end
    $display("  element tracking: %0d beats checked, %0d read the tracked element after a write",
             beats, tracked_reads);
    if (tracked_reads == 0) begin
      $display("ERROR tracked element never read back");
      errors++;
    end
    $display("%s ctb_dl_element_tracking", errors == 0 ? "PASS" : "FAIL");
    $display("%0d passed, %0d failed", errors == 0 ? 2 : 1, errors == 0 ? 0 : 1);
    if (errors != 0) $fatal(1, "failures");
    $finish;
  end

endmodule
