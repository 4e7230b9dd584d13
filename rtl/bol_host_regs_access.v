// Host register bus access

module bol_host_regs_access (
    clk,
    rst_n,
    s_axil_awaddr,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    s_axil_rready,
    geometry_writable,
    window_value_ok,
    soft_value_ok,
    read_data,
    read_resp,
    write_fire,
    write_addr,
    write_data,
    write_strb
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DATA_W = 32;
  localparam integer WRITE_W = 32;
  localparam integer STRB_W = 4;

  input wire clk;
  input wire rst_n;
  input wire [BOL_REG_ADDR_W-1:0] s_axil_awaddr;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [32-1:0] s_axil_wdata;
  input wire [4-1:0] s_axil_wstrb;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  output wire [2-1:0] s_axil_bresp;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output wire [32-1:0] s_axil_rdata;
  output wire [2-1:0] s_axil_rresp;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  input wire geometry_writable;
  input wire window_value_ok;
  input wire soft_value_ok;
  input wire [DATA_W-1:0] read_data;
  input wire [2-1:0] read_resp;
  output wire write_fire;
  output wire [BOL_REG_ADDR_W-1:0] write_addr;
  output wire [WRITE_W-1:0] write_data;
  output wire [STRB_W-1:0] write_strb;

  // Bus responses
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  // Write channel
  reg aw_have_reg;
  reg aw_have_next;
  reg awready_reg;
  reg [BOL_REG_ADDR_W-1:0] aw_addr_reg;
  reg w_have_reg;
  reg w_have_next;
  reg wready_reg;
  reg [WRITE_W-1:0] w_data_reg;
  reg [STRB_W-1:0] w_strb_reg;
  reg bvalid_reg;
  reg bvalid_next;
  reg [1:0] bresp_reg;
  reg [1:0] bresp_next;

  // Read channel
  reg arready_reg;
  reg rvalid_reg;
  reg rvalid_next;
  reg [DATA_W-1:0] rdata_reg;
  reg [1:0] rresp_reg;

  wire aw_fire;
  wire w_fire;
  wire ar_fire;

  // Channel handshakes
  assign aw_fire = s_axil_awvalid & s_axil_awready;
  assign w_fire = s_axil_wvalid & s_axil_wready;
  assign ar_fire = s_axil_arvalid & s_axil_arready;
  assign write_fire = aw_have_reg & w_have_reg & ~bvalid_reg;

  // Accept address and data in either order
  always @* begin
    aw_have_next = aw_have_reg;
    w_have_next  = w_have_reg;
    bvalid_next  = bvalid_reg;
    bresp_next   = bresp_reg;

    if (aw_fire) begin
      aw_have_next = 1'b1;
    end
    if (w_fire) begin
      w_have_next = 1'b1;
    end

    if (bvalid_reg & s_axil_bready) begin
      bvalid_next = 1'b0;
    end

    if (write_fire) begin
      aw_have_next = 1'b0;
      w_have_next  = 1'b0;
      bvalid_next  = 1'b1;
      bresp_next   = RESP_OKAY;
      case (aw_addr_reg)
        BOL_REG_ID, BOL_REG_FEATURES, BOL_REG_SIZE, BOL_REG_CONTROL, BOL_REG_STATUS,
        BOL_REG_VIOLATION, BOL_REG_FLIP_CAP, BOL_REG_DEADLINE, BOL_REG_BP_ITERS,
        BOL_REG_BP_SCALE, BOL_REG_BP_PRIOR, BOL_REG_BP_RESERVE, BOL_REG_READOUT_LIMIT,
        BOL_REG_ROUNDS, BOL_REG_OVERRUNS, BOL_REG_DEADLINE_STOPS, BOL_REG_FRAMING_ERRORS,
        BOL_REG_NO_CODE_ROUNDS, BOL_REG_READOUTS, BOL_REG_READOUT_LIMIT_STOPS, BOL_REG_ERRORS,
        BOL_REG_IRQ_ENABLE, BOL_REG_LLR_SHADOW0, BOL_REG_LLR_SHADOW1, BOL_REG_LLR_SHADOW2,
        BOL_REG_LLR_SHADOW3, BOL_REG_LLR_TABLE0, BOL_REG_LLR_TABLE1, BOL_REG_LLR_TABLE2,
        BOL_REG_LLR_TABLE3: begin
          bresp_next = RESP_OKAY;
        end
        BOL_REG_NUM_LOGICALS, BOL_REG_NUM_QUBITS, BOL_REG_X_GENS, BOL_REG_Z_GENS,
        BOL_REG_BP_BEATS: begin
          bresp_next = geometry_writable ? RESP_OKAY : RESP_SLVERR;
        end
        BOL_REG_WINDOW: begin
          bresp_next = window_value_ok ? RESP_OKAY : RESP_SLVERR;
        end
        BOL_REG_SOFT: begin
          bresp_next = soft_value_ok ? RESP_OKAY : RESP_SLVERR;
        end
        default: begin
          bresp_next = RESP_SLVERR;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_have_reg <= 1'b0;
      w_have_reg  <= 1'b0;
      awready_reg <= 1'b1;
      wready_reg  <= 1'b1;
      bvalid_reg  <= 1'b0;
      bresp_reg   <= RESP_OKAY;
    end else begin
      aw_have_reg <= aw_have_next;
      w_have_reg  <= w_have_next;
      awready_reg <= ~aw_have_next;
      wready_reg  <= ~w_have_next;
      bvalid_reg  <= bvalid_next;
      bresp_reg   <= bresp_next;
    end
  end

  // Capture write payload
  always @(posedge clk) begin
    if (aw_fire) begin
      aw_addr_reg <= s_axil_awaddr;
    end
    if (w_fire) begin
      w_data_reg <= s_axil_wdata[WRITE_W-1:0];
      w_strb_reg <= s_axil_wstrb[STRB_W-1:0];
    end
  end

  assign write_addr = aw_addr_reg;
  assign write_data = w_data_reg;
  assign write_strb = w_strb_reg;

  // Return read data
  // Read data is sampled in the cycle the address is accepted, so a write
  // that takes effect in that cycle is not yet visible.
  always @* begin
    rvalid_next = rvalid_reg;
    if (rvalid_reg & s_axil_rready) begin
      rvalid_next = 1'b0;
    end
    if (ar_fire) begin
      rvalid_next = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      arready_reg <= 1'b1;
      rvalid_reg  <= 1'b0;
    end else begin
      arready_reg <= ~rvalid_next;
      rvalid_reg  <= rvalid_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rresp_reg <= RESP_OKAY;
    end else if (ar_fire) begin
      rresp_reg <= read_resp;
    end
  end

  always @(posedge clk) begin
    if (ar_fire) begin
      rdata_reg <= read_data;
    end
  end

  // Gate handshakes with the reset input
  // The registers reach their reset values only at the end of the first
  // reset cycle, so the ports are gated to stay silent during that cycle.
  assign s_axil_awready = awready_reg & rst_n;
  assign s_axil_wready  = wready_reg & rst_n;
  assign s_axil_bvalid  = bvalid_reg & rst_n;
  assign s_axil_bresp   = bresp_reg;
  assign s_axil_arready = arready_reg & rst_n;
  assign s_axil_rvalid  = rvalid_reg & rst_n;
  assign s_axil_rdata   = rdata_reg;
  assign s_axil_rresp   = rresp_reg;

endmodule
