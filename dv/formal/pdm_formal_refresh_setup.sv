// =============================================================================
// pdm_formal_refresh_setup.sv : reset, set-point load and static REF_CFG
// =============================================================================

module pdm_formal_refresh_setup #(
    parameter integer TREFI_MIN = 2,
    parameter integer TREFI_MAX = 7,
    parameter integer POSTPONE_MAX = 15,
    parameter integer MODE = 0,
    parameter integer HELD = 0
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        run_en,
    input  wire [15:0] cfg_trefi,
    input  wire [ 6:0] cfg_postpone_in,
    input  wire [ 6:0] cfg_urgent_in,
    input  wire        cfg_ref_all_bank_in,
    output reg         first_q,
    output reg         started_q,
    output wire        load,
    output wire [ 6:0] cfg_postpone,
    output wire [ 6:0] cfg_urgent,
    output wire        cfg_ref_all_bank
);

  // ===========================================================================
  // Reset, one set-point load, then the run
  // ===========================================================================
  // Reset is up in the first cycle only. The load follows it with the run
  // (traffic or DQ training) still off.
  initial first_q = 1'b1;

  always @(posedge clk) begin
    first_q <= 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  assign load = !first_q && !started_q;

  always @(*) begin
    assume (rst_n == !first_q);
    if (load) begin
      assume ((cfg_trefi >= TREFI_MIN) && (cfg_trefi <= TREFI_MAX));
      assume (!run_en);
    end
  end

  // ===========================================================================
  // Static REF_CFG and refresh mode
  // ===========================================================================
  // HELD 1 takes the fields in the first cycle and holds them in registers.
  // HELD 0 passes the inputs on and assumes them unchanged after the first
  // cycle. MODE 1 fixes per-bank refresh and 2 all-bank refresh.
  reg [6:0] postpone_q;
  reg [6:0] urgent_q;
  reg       all_bank_q;

  generate
    if (HELD != 0) begin : g_held
      assign cfg_postpone     = first_q ? cfg_postpone_in : postpone_q;
      assign cfg_urgent       = first_q ? cfg_urgent_in : urgent_q;
      assign cfg_ref_all_bank = first_q ? cfg_ref_all_bank_in : all_bank_q;
    end else begin : g_free
      assign cfg_postpone     = cfg_postpone_in;
      assign cfg_urgent       = cfg_urgent_in;
      assign cfg_ref_all_bank = cfg_ref_all_bank_in;

      always @(*) begin
        if (!first_q) begin
          assume ((cfg_postpone == postpone_q) && (cfg_urgent == urgent_q) &&
                  (cfg_ref_all_bank == all_bank_q));
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    postpone_q <= cfg_postpone;
    urgent_q   <= cfg_urgent;
    all_bank_q <= cfg_ref_all_bank;
  end

  // URGENT at least eight below POSTPONE
  always @(*) begin
    assume (cfg_postpone <= POSTPONE_MAX);
    if (MODE != 0) begin
      assume (cfg_ref_all_bank == (MODE == 2));
    end
    assume ({1'b0, cfg_urgent} + 8'd8 <= {1'b0, cfg_postpone});
  end

endmodule
