module pmap_top_checker
  import pmap_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic pipe_en,
    input logic admit_valid_s0,
    input logic admit_port_s0,
    input tag_t admit_tag_s0,
    input logic release_valid_s48,
    input logic release_port_s48,
    input tag_t release_tag_s48,
    input global_count_mask_t feedback_ctrl_count,
    input global_count_mask_t lookup_ctrl_fb_count
);

  typedef struct packed {
    logic valid;
    logic port;
    tag_t tag;
  } admission_t;

  // admissions seen, delayed by the pipeline depth in enabled cycles
  admission_t [PIPE_DEPTH-1:0] history_q;
  admission_t expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= '0;
    end else if (pipe_en) begin
      history_q <= {
        history_q[PIPE_DEPTH-2:0], admission_t'({admit_valid_s0, admit_port_s0, admit_tag_s0})
      };
    end
  end

  assign expected = history_q[PIPE_DEPTH-1];

  // every admitted packet is released exactly 48 enabled cycles later, on its own port
  a_release_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_en && expected.valid |-> release_valid_s48)
  else
    $error(
        "pmap_top_checker: tag %0d admitted 48 enabled cycles ago was not released", expected.tag
    );

  a_release_admitted :
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_en && release_valid_s48 |-> expected.valid)
  else
    $error(
        "pmap_top_checker: release of tag %0d without an admission 48 enabled cycles before",
        release_tag_s48
    );

  a_release_identity :
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_en && release_valid_s48 && expected.valid |->
      (release_tag_s48 == expected.tag) && (release_port_s48 == expected.port))
  else
    $error(
        "pmap_top_checker: released tag %0d port %0d, expected tag %0d port %0d",
        release_tag_s48,
        release_port_s48,
        expected.tag,
        expected.port
    );

  // the two feedback count sources never name the same counter
  a_fb_count_sources :
  assert property (@(posedge clk) disable iff (!rst_n)
    (feedback_ctrl_count & lookup_ctrl_fb_count) == '0)
  else
    $error(
        "pmap_top_checker: feedback and lookup both count %h",
        feedback_ctrl_count & lookup_ctrl_fb_count
    );

  c_release :
  cover property (@(posedge clk) disable iff (!rst_n) pipe_en && release_valid_s48);

endmodule

bind pmap_top pmap_top_checker u_pmap_top_checker (
    .clk                 (clk),
    .rst_n               (rst_n_sync),
    .pipe_en             (pipe_en),
    .admit_valid_s0      (admit_valid_s0),
    .admit_port_s0       (admit_port_s0),
    .admit_tag_s0        (admit_tag_s0),
    .release_valid_s48   (release_valid_s48),
    .release_port_s48    (release_port_s48),
    .release_tag_s48     (release_tag_s48),
    .feedback_ctrl_count (feedback_ctrl_count),
    .lookup_ctrl_fb_count(lookup_ctrl_fb_count)
);
