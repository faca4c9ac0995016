// ECC register of a collar that stores codewords: read counts and first event
module cmb_ecc_register (
    clk,
    rst_n,
    clear,
    read_corrected,
    read_failing,
    read_slice,
    read_syndrome,
    read_latent,
    read_address,
    image
);

  `include "cmb_memory_map.vh"

  localparam integer REGISTER_W = 64;
  localparam integer COUNT_W = 16;
  localparam integer SYNDROME_W = 8;
  localparam [1:0] CLASS_CORRECTED = 2'd1;
  localparam [1:0] CLASS_FAILING = 2'd2;

  input clk;
  input rst_n;
  input clear;

  // Class of a graded read, the lowest slice of that class and its syndrome
  input read_corrected;
  input read_failing;
  input read_slice;
  input [SYNDROME_W-1:0] read_syndrome;
  input read_latent;
  input [CMB_LADDR_W-1:0] read_address;

  output [REGISTER_W-1:0] image;

  reg [COUNT_W-1:0] corrected_count_reg;
  reg [COUNT_W-1:0] corrected_count_next;
  reg [COUNT_W-1:0] failing_count_reg;
  reg [COUNT_W-1:0] failing_count_next;
  reg event_valid_reg;
  reg event_valid_next;
  reg event_slice_reg;
  reg event_slice_next;
  reg [SYNDROME_W-1:0] event_syndrome_reg;
  reg [SYNDROME_W-1:0] event_syndrome_next;
  reg [1:0] event_class_reg;
  reg [1:0] event_class_next;
  reg event_latent_reg;
  reg event_latent_next;
  reg [CMB_LADDR_W-1:0] event_address_reg;
  reg [CMB_LADDR_W-1:0] event_address_next;

  // A clear and a read in the same cycle keep the read
  always @(*) begin
    corrected_count_next = corrected_count_reg;
    failing_count_next = failing_count_reg;
    event_valid_next = event_valid_reg;
    event_slice_next = event_slice_reg;
    event_syndrome_next = event_syndrome_reg;
    event_class_next = event_class_reg;
    event_latent_next = event_latent_reg;
    event_address_next = event_address_reg;

    if (clear) begin
      corrected_count_next = {COUNT_W{1'b0}};
      failing_count_next = {COUNT_W{1'b0}};
      event_valid_next = 1'b0;
      event_slice_next = 1'b0;
      event_syndrome_next = {SYNDROME_W{1'b0}};
      event_class_next = 2'd0;
      event_latent_next = 1'b0;
      event_address_next = {CMB_LADDR_W{1'b0}};
    end

    // Saturating counts
    if (read_corrected && corrected_count_next != {COUNT_W{1'b1}}) begin
      corrected_count_next = corrected_count_next + 1'b1;
    end
    if (read_failing && failing_count_next != {COUNT_W{1'b1}}) begin
      failing_count_next = failing_count_next + 1'b1;
    end

    // First event since the last clear
    if ((read_corrected || read_failing) && !event_valid_next) begin
      event_valid_next = 1'b1;
      event_slice_next = read_slice;
      event_syndrome_next = read_syndrome;
      event_class_next = read_failing ? CLASS_FAILING : CLASS_CORRECTED;
      event_latent_next = read_latent;
      event_address_next = read_address;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      corrected_count_reg <= {COUNT_W{1'b0}};
      failing_count_reg <= {COUNT_W{1'b0}};
      event_valid_reg <= 1'b0;
      event_slice_reg <= 1'b0;
      event_syndrome_reg <= {SYNDROME_W{1'b0}};
      event_class_reg <= 2'd0;
      event_latent_reg <= 1'b0;
      event_address_reg <= {CMB_LADDR_W{1'b0}};
    end else begin
      corrected_count_reg <= corrected_count_next;
      failing_count_reg <= failing_count_next;
      event_valid_reg <= event_valid_next;
      event_slice_reg <= event_slice_next;
      event_syndrome_reg <= event_syndrome_next;
      event_class_reg <= event_class_next;
      event_latent_reg <= event_latent_next;
      event_address_reg <= event_address_next;
    end
  end

  assign image = {
    3'd0,
    event_address_reg,
    event_latent_reg,
    event_class_reg,
    event_syndrome_reg,
    event_slice_reg,
    event_valid_reg,
    failing_count_reg,
    corrected_count_reg
  };

endmodule
