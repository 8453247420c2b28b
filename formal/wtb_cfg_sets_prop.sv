// Proof harness of the configuration sets: the active and LKG sets change only whole
module wtb_cfg_sets_prop
  import wtb_pkg::*;
#(
    parameter bit EN_FRESH = 1'b1,
    parameter bit EN_SELFTEST = 1'b1,
    localparam int unsigned INDEX_W = 7
) (
    input logic               clk,
    input logic               rst_n,
    input logic               write_en,
    input logic [INDEX_W-1:0] write_index,
    input logic [       31:0] write_data,
    input logic [        3:0] write_strb,
    input logic               active_we,
    input logic               active_from_lkg,
    input logic               lkg_we,
    input logic [INDEX_W-1:0] read_index
);

  cfg_t shadow;
  cfg_t active;
  cfg_t lkg;
  logic integrity_error;

  wtb_cfg_sets #(
      .EN_FRESH   (EN_FRESH),
      .EN_SELFTEST(EN_SELFTEST)
  ) u_sets (
      .clk            (clk),
      .rst_n          (rst_n),
      .write_en       (write_en),
      .write_index    (write_index),
      .write_data     (write_data),
      .write_strb     (write_strb),
      .active_we      (active_we),
      .active_from_lkg(active_from_lkg),
      .lkg_we         (lkg_we),
      .read_index     (read_index),
      .read_mapped    (),
      .read_shadow    (),
      .read_active    (),
      .read_lkg       (),
      .shadow         (shadow),
      .active         (active),
      .lkg            (lkg),
      .check_code     (),
      .integrity_error(integrity_error)
  );

  // The proof starts in reset
  logic started_q;

  wtb_prop_start u_start (
      .clk    (clk),
      .rst_n  (rst_n),
      .started(started_q)
  );

  // Expected sets after this edge
  cfg_t active_next_q;
  cfg_t lkg_next_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_next_q <= cfg_reset();
      lkg_next_q    <= cfg_reset();
    end else begin
      active_next_q <= active;
      lkg_next_q    <= lkg;
      if (active_we) active_next_q <= active_from_lkg ? lkg : shadow;
      if (lkg_we) lkg_next_q <= active;
    end
  end

  // Properties, each one expression per clock
  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      // the active set holds, or takes the whole shadow or LKG set, from the reset set on
      assert (active == active_next_q);
      // the LKG set holds, or takes the whole active set
      assert (lkg == lkg_next_q);
      // no integrity fault without a flipped bit
      assert (!integrity_error);
    end
  end

endmodule
