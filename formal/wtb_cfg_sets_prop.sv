// Proof harness of the configuration sets: the active and LKG sets change only whole. With
// INTEGRITY set it proves instead that no integrity fault is raised without a flipped bit.
module wtb_cfg_sets_prop
  import wtb_pkg::*;
#(
    parameter bit EN_FRESH = 1'b1,
    parameter bit EN_SELFTEST = 1'b1,
    parameter bit EN_NET = 1'b1,
    parameter bit INTEGRITY = 1'b0,
    localparam int unsigned INDEX_W = 7,
    localparam int unsigned BIT_W = $clog2(CFG_W)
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
    input logic [INDEX_W-1:0] read_index,
    input logic [  BIT_W-1:0] bit_index
);

  cfg_t shadow;
  cfg_t active;
  cfg_t lkg;
  logic integrity_error;

  wtb_cfg_sets #(
      .EN_FRESH   (EN_FRESH),
      .EN_SELFTEST(EN_SELFTEST),
      .EN_NET     (EN_NET)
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

  // One bit of the sets, at a free index that holds for the whole proof, so the proof covers
  // every bit without keeping a second copy of the sets
  logic [BIT_W-1:0] bit_index_q;
  logic             active_bit_next_q;
  logic             lkg_bit_next_q;
  cfg_t             reset_set;

  assign reset_set = cfg_reset();

  always_comb begin
    assume (bit_index < BIT_W'(CFG_W));
    if (started_q) assume (bit_index == bit_index_q);
  end

  always_ff @(posedge clk) begin
    bit_index_q <= bit_index;
    if (!rst_n) begin
      active_bit_next_q <= reset_set[bit_index];
      lkg_bit_next_q    <= reset_set[bit_index];
    end else begin
      active_bit_next_q <= active[bit_index];
      lkg_bit_next_q    <= lkg[bit_index];
      if (active_we) active_bit_next_q <= active_from_lkg ? lkg[bit_index] : shadow[bit_index];
      if (lkg_we) lkg_bit_next_q <= active[bit_index];
    end
  end

  // Properties, each one expression per clock
  always_ff @(posedge clk) begin
    if (started_q && rst_n && !INTEGRITY) begin
      // the active set holds, or takes the whole shadow or LKG set, from the reset set on
      assert (active[bit_index] == active_bit_next_q);
      // the LKG set holds, or takes the whole active set
      assert (lkg[bit_index] == lkg_bit_next_q);
    end
    if (started_q && rst_n && INTEGRITY) begin
      // no integrity fault without a flipped bit
      assert (!integrity_error);
    end
  end

endmodule
