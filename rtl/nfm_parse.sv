// =============================================================================
// nfm_parse.sv : header walk, flow key and parsed-header record
// =============================================================================

module nfm_parse
  import nfm_pkg::*;
  import nfm_parse_pkg::*;
(
    input  logic    clk,
    input  logic    rst_n,
    input  logic    rx_parse_valid,
    output logic    rx_parse_ready,
    input  desc_t   rx_parse_desc,
    output logic    parse_exact_valid,
    input  logic    parse_exact_ready,
    output parsed_t parse_exact_parsed,
    input  logic    csr_parse_key_ignore_port,
    input  logic    csr_parse_key_ignore_vlan
);

  // ===========================================================================
  // Flow control
  // ===========================================================================

  // Every stage moves together while the skid register is empty. The skid
  // register takes the one record that leaves the walk in the cycle the output
  // stalls, so neither ready path goes through the pipeline.
  logic    run_q;
  logic    advance;
  logic    accept_s0;
  logic    out_valid_q;
  parsed_t out_parsed_q;
  logic    skid_valid_q;
  parsed_t skid_parsed_q;
  logic    out_load;
  logic    walk_push;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  assign advance        = !skid_valid_q;
  assign rx_parse_ready = run_q && !skid_valid_q;
  assign accept_s0      = rx_parse_valid && rx_parse_ready;

  // ===========================================================================
  // Key settings
  // ===========================================================================

  logic key_ignore_port_q;
  logic key_ignore_vlan_q;
  logic commit_s0;

  // A rule mark passes like a frame and leaves the key settings alone
  assign commit_s0 = accept_s0 && rx_parse_desc.marker && !rx_parse_desc.rule_mark;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_ignore_port_q <= 1'b0;
      key_ignore_vlan_q <= 1'b0;
    end else if (commit_s0) begin
      key_ignore_port_q <= csr_parse_key_ignore_port;
      key_ignore_vlan_q <= csr_parse_key_ignore_vlan;
    end
  end

  // ===========================================================================
  // Walk stages
  // ===========================================================================

  localparam int unsigned STEP_WINDOW_FIRST[STEPS] = '{
      L4_FIRST_WORD,
      STEP_FIRST_WORD + EXT_MIN_WORDS,
      STEP_FIRST_WORD + 2 * EXT_MIN_WORDS,
      STEP_FIRST_WORD + 3 * EXT_MIN_WORDS,
      STEP_FIRST_WORD + 4 * EXT_MIN_WORDS
  };

  window_words_t             window_s0;
  logic                      valid_s1;
  walk_t                     walk_s1;
  window_words_t             window_s1;
  logic                      valid_s2;
  walk_t                     walk_s2;
  window_words_t             window_s2;
  logic                      valid_s3;
  walk_t                     walk_s3;
  window_words_t             window_s3;
  logic          [  STEPS:0] step_valid;
  walk_t         [  STEPS:0] step_walk;
  window_words_t [STEPS-1:0] step_window;
  parsed_t                   parsed_l4;

  assign window_s0 = words_from_window(rx_parse_desc.window);

  // Ethernet and VLAN tags
  nfm_parse_l2 u_l2 (
      .clk            (clk),
      .rst_n          (rst_n),
      .advance        (advance),
      .valid_in       (accept_s0),
      .desc_in        (rx_parse_desc),
      .key_ignore_port(key_ignore_port_q),
      .key_ignore_vlan(key_ignore_vlan_q),
      .valid_out      (valid_s1),
      .walk_out       (walk_s1)
  );

  nfm_parse_window #(
      .FIRST_WORD(L2_FIRST_WORD)
  ) u_window_s1 (
      .clk       (clk),
      .enable    (accept_s0),
      .window_in (window_s0),
      .window_out(window_s1)
  );

  // MPLS labels
  nfm_parse_mpls u_mpls (
      .clk      (clk),
      .rst_n    (rst_n),
      .advance  (advance),
      .valid_in (valid_s1),
      .walk_in  (walk_s1),
      .window_in(window_s1),
      .valid_out(valid_s2),
      .walk_out (walk_s2)
  );

  nfm_parse_window #(
      .FIRST_WORD(L2_FIRST_WORD)
  ) u_window_s2 (
      .clk       (clk),
      .enable    (advance && valid_s1),
      .window_in (window_s1),
      .window_out(window_s2)
  );

  // IP header
  nfm_parse_l3 u_l3 (
      .clk      (clk),
      .rst_n    (rst_n),
      .advance  (advance),
      .valid_in (valid_s2),
      .walk_in  (walk_s2),
      .window_in(window_s2),
      .valid_out(valid_s3),
      .walk_out (walk_s3)
  );

  nfm_parse_window #(
      .FIRST_WORD(L4_FIRST_WORD)
  ) u_window_s3 (
      .clk       (clk),
      .enable    (advance && valid_s2),
      .window_in (window_s2),
      .window_out(window_s3)
  );

  // Extension headers and transport select
  assign step_valid[0]  = valid_s3;
  assign step_walk[0]   = walk_s3;
  assign step_window[0] = window_s3;

  for (genvar k = 0; k < STEPS; k++) begin : g_step
    nfm_parse_step u_step (
        .clk      (clk),
        .rst_n    (rst_n),
        .advance  (advance),
        .valid_in (step_valid[k]),
        .walk_in  (step_walk[k]),
        .window_in(step_window[k]),
        .valid_out(step_valid[k+1]),
        .walk_out (step_walk[k+1])
    );

    if (k + 1 < STEPS) begin : g_window
      nfm_parse_window #(
          .FIRST_WORD(STEP_WINDOW_FIRST[k+1])
      ) u_window (
          .clk       (clk),
          .enable    (advance && step_valid[k]),
          .window_in (step_window[k]),
          .window_out(step_window[k+1])
      );
    end
  end

  // Transport header and record
  nfm_parse_l4 u_l4 (
      .walk_in   (step_walk[STEPS]),
      .parsed_out(parsed_l4)
  );

  // ===========================================================================
  // Output and skid registers
  // ===========================================================================

  assign out_load  = !out_valid_q || parse_exact_ready;
  assign walk_push = step_valid[STEPS] && advance;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q  <= skid_valid_q || walk_push;
      skid_valid_q <= 1'b0;
    end else if (walk_push) begin
      skid_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load && (skid_valid_q || walk_push)) begin
      out_parsed_q <= skid_valid_q ? skid_parsed_q : parsed_l4;
    end
  end

  always_ff @(posedge clk) begin
    if (!out_load && walk_push) begin
      skid_parsed_q <= parsed_l4;
    end
  end

  assign parse_exact_valid  = out_valid_q;
  assign parse_exact_parsed = out_parsed_q;

endmodule
