// Dictionary scrubber. It walks every address of every valid image and
// visits each one through the lanes' own memory ports: a read of all lanes,
// a write-back of the reference codeword into the copies that were not clean,
// and a re-read of those copies. Each access takes a slot, a cycle with no
// lane group at the lookup's input, once the scrubber is due again; when none
// comes it holds the lane scheduler for one cycle to make one.

`include "tjw_defs.vh"

module tjw_dict_scrub #(
    parameter DICT_ADDR_WIDTH = 11,
    parameter LANES           = 8
) (
    input wire clk,
    input wire rst_n,

    input wire                             s_grp_valid,
    input wire [                      1:0] dict_valid,
    input wire                             cfg_scrub_enable,
    input wire [`TJW_SCRUB_INTERVAL_W-1:0] cfg_scrub_interval,

    input wire wr_hold_valid,
    input wire wr_hold_image,
    input wire wr_issue_valid,
    input wire wr_issue_image,

    output wire                              slot_take,
    output wire                              slot_read,
    output wire [               3*LANES-1:0] slot_write,
    output wire                              slot_image,
    output wire [       DICT_ADDR_WIDTH-1:0] slot_addr,
    output wire [`TJW_PARTS*`TJW_CODE_W-1:0] slot_data,

    input wire [                3*LANES-1:0] copy_clean,
    input wire [                3*LANES-1:0] copy_decodes,
    input wire [3*LANES*`TJW_SYNDROME_W-1:0] copy_syndrome,
    input wire [    3*LANES*`TJW_CODE_W-1:0] copy_codeword,

    output reg                       scrub_hold,
    output reg [DICT_ADDR_WIDTH-1:0] scrub_status_addr,
    output reg                       scrub_status_image,
    output reg                       scrub_status_visit,

    output reg [3*LANES-1:0] ev_scrub_corrected,
    output reg [3*LANES-1:0] ev_scrub_written,
    output reg [3*LANES-1:0] ev_scrub_persist,
    output reg [        2:0] ev_scrub_uncorr,
    output reg               ev_scrub_pass,
    output reg               ev_scrub_hold,

    output wire                  log_valid,
    output wire                  log_multiple,
    output wire [`TJW_LOG_W-1:0] log_entry
);

  localparam PARTS = `TJW_PARTS;
  localparam COPIES = PARTS * LANES;
  localparam CODE_W = `TJW_CODE_W;
  localparam INTERVAL_W = `TJW_SCRUB_INTERVAL_W;
  localparam [DICT_ADDR_WIDTH-1:0] LAST_ADDR = {DICT_ADDR_WIDTH{1'b1}};

  // The hold is raised in the 63rd waiting cycle so that the lane scheduler
  // leaves out the group of the 65th.
  localparam WAIT_W = 7;
  localparam [WAIT_W-1:0] HOLD_AT = `TJW_SCRUB_FORCE_AFTER - 2;

  // Visit phases
  localparam PHASE_W = 3;
  localparam [PHASE_W-1:0] PHASE_IDLE = 3'd0;
  localparam [PHASE_W-1:0] PHASE_READ = 3'd1;
  localparam [PHASE_W-1:0] PHASE_WRITE = 3'd2;
  localparam [PHASE_W-1:0] PHASE_REREAD = 3'd3;
  localparam [PHASE_W-1:0] PHASE_CHECK = 3'd4;

  // Walk and visit state
  reg [DICT_ADDR_WIDTH-1:0] addr_reg;
  reg image_reg;
  reg [PHASE_W-1:0] phase_reg;
  reg image1_valid_reg;
  reg [1:0] flight_reg;
  reg drop_reg;
  reg [COPIES-1:0] dirty_reg;
  reg [PARTS*CODE_W-1:0] reference_reg;

  // Due timer and hold
  reg [INTERVAL_W-1:0] timer_reg;
  reg enable_reg;
  reg [WAIT_W-1:0] wait_reg;

  wire [     INTERVAL_W-1:0] reload = (cfg_scrub_interval == {INTERVAL_W{1'b0}}) ?
      {INTERVAL_W{1'b0}} : cfg_scrub_interval - 1'b1;
  wire due = timer_reg == {INTERVAL_W{1'b0}};
  wire enable_rise = cfg_scrub_enable && !enable_reg;

  // Slot claim
  wire start_ready = phase_reg == PHASE_IDLE && dict_valid[image_reg];
  wire slot_ready = start_ready || phase_reg == PHASE_WRITE || phase_reg == PHASE_REREAD;
  wire pending = cfg_scrub_enable && due && slot_ready;
  wire blocked = wr_hold_valid && wr_hold_image == image_reg;

  assign slot_take  = pending && !s_grp_valid && !blocked;
  assign slot_read  = slot_take && phase_reg != PHASE_WRITE;
  assign slot_write = dirty_reg & {COPIES{slot_take && phase_reg == PHASE_WRITE}};
  assign slot_image = image_reg;
  assign slot_addr  = addr_reg;
  assign slot_data  = reference_reg;

  // A loader write that reaches the visit's image after its first read
  wire loader_hit = wr_issue_valid && wr_issue_image == image_reg;

  // Read results, two cycles after the slot
  wire result = flight_reg[1] && cfg_scrub_enable;
  wire first_result = result && phase_reg == PHASE_READ;
  wire check_result = result && phase_reg == PHASE_CHECK;

  // Reference per partition: lowest lane whose copy decodes
  reg [PARTS*CODE_W-1:0] reference;
  reg [PARTS-1:0] has_reference;
  reg [COPIES-1:0] not_clean;

  integer lane;
  integer part;

  always @* begin
    reference = {PARTS * CODE_W{1'b0}};
    has_reference = {PARTS{1'b0}};
    for (part = 0; part < PARTS; part = part + 1) begin
      for (lane = LANES - 1; lane >= 0; lane = lane - 1) begin
        if (copy_decodes[PARTS*lane+part]) begin
          reference[part*CODE_W+:CODE_W] = copy_codeword[(PARTS*lane+part)*CODE_W+:CODE_W];
          has_reference[part] = 1'b1;
        end
      end
    end
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      for (part = 0; part < PARTS; part = part + 1) begin
        not_clean[PARTS*lane+part] = !copy_clean[PARTS*lane+part] && has_reference[part];
      end
    end
  end

  wire [COPIES-1:0] repair = not_clean & {COPIES{first_result}};
  wire [PARTS-1:0] lost = ~has_reference & {PARTS{first_result}};
  wire [COPIES-1:0] persist = dirty_reg & ~copy_clean & {COPIES{check_result}};

  // Visit end and walk step
  wire dropped = drop_reg || loader_hit;
  wire write_needed = |not_clean && !dropped;
  wire               wait_drop = (phase_reg == PHASE_WRITE || phase_reg == PHASE_REREAD) &&
      loader_hit && cfg_scrub_enable;
  wire visit_end = first_result && !write_needed || check_result || wait_drop;
  wire               skip = cfg_scrub_enable && phase_reg == PHASE_IDLE &&
      dict_valid != 2'b00 && !dict_valid[image_reg];
  wire step = visit_end || skip;

  // The place after image 0 depends on image 1's valid bit as the visit
  // started, so a commit during the visit takes effect at the next address.
  wire next_image = !image_reg && (skip || image1_valid_reg);
  wire [DICT_ADDR_WIDTH-1:0] next_addr = next_image ? addr_reg : addr_reg + 1'b1;
  wire pass_done = visit_end && addr_reg == LAST_ADDR && (image_reg || !image1_valid_reg);

  wire hold_next = pending && !slot_take && wait_reg == HOLD_AT;

  always @(posedge clk) begin
    if (!rst_n) begin
      addr_reg <= {DICT_ADDR_WIDTH{1'b0}};
      image_reg <= 1'b0;
      phase_reg <= PHASE_IDLE;
      image1_valid_reg <= 1'b0;
      flight_reg <= 2'b00;
      drop_reg <= 1'b0;
      dirty_reg <= {COPIES{1'b0}};
      timer_reg <= `TJW_SCRUB_INTERVAL_RESET - 1'b1;
      enable_reg <= 1'b1;
      wait_reg <= {WAIT_W{1'b0}};
      scrub_hold <= 1'b0;
    end else begin
      enable_reg <= cfg_scrub_enable;
      scrub_hold <= hold_next;

      // Due timer
      if (slot_take || enable_rise) begin
        timer_reg <= reload;
      end else if (!due) begin
        timer_reg <= timer_reg - 1'b1;
      end

      if (pending && !slot_take) begin
        wait_reg <= wait_reg + 1'b1;
      end else begin
        wait_reg <= {WAIT_W{1'b0}};
      end

      // Walk
      if (step) begin
        addr_reg  <= next_addr;
        image_reg <= next_image;
      end
      if (slot_take && phase_reg == PHASE_IDLE) begin
        image1_valid_reg <= dict_valid[1];
      end

      // Visit
      flight_reg <= {flight_reg[0], slot_read};
      if (!cfg_scrub_enable) begin
        phase_reg  <= PHASE_IDLE;
        flight_reg <= 2'b00;
        dirty_reg  <= {COPIES{1'b0}};
      end else if (visit_end) begin
        phase_reg <= PHASE_IDLE;
        dirty_reg <= {COPIES{1'b0}};
      end else if (first_result) begin
        phase_reg <= PHASE_WRITE;
        dirty_reg <= not_clean;
      end else if (slot_take) begin
        case (phase_reg)
          PHASE_IDLE:  phase_reg <= PHASE_READ;
          PHASE_WRITE: phase_reg <= PHASE_REREAD;
          default:     phase_reg <= PHASE_CHECK;
        endcase
      end

      if (slot_take) begin
        drop_reg <= 1'b0;
      end else if (phase_reg == PHASE_READ && loader_hit) begin
        drop_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (first_result) begin
      reference_reg <= reference;
    end
  end

  // Status and events
  always @(posedge clk) begin
    if (!rst_n) begin
      scrub_status_addr  <= {DICT_ADDR_WIDTH{1'b0}};
      scrub_status_image <= 1'b0;
      scrub_status_visit <= 1'b0;
      ev_scrub_corrected <= {COPIES{1'b0}};
      ev_scrub_written   <= {COPIES{1'b0}};
      ev_scrub_persist   <= {COPIES{1'b0}};
      ev_scrub_uncorr    <= 3'b000;
      ev_scrub_pass      <= 1'b0;
      ev_scrub_hold      <= 1'b0;
    end else begin
      scrub_status_addr  <= skip ? next_addr : addr_reg;
      scrub_status_image <= skip ? next_image : image_reg;
      scrub_status_visit <= phase_reg != PHASE_IDLE;
      ev_scrub_corrected <= repair;
      ev_scrub_written   <= slot_write;
      ev_scrub_persist   <= persist;
      ev_scrub_uncorr    <= lost;
      ev_scrub_pass      <= pass_done;
      ev_scrub_hold      <= hold_next;
    end
  end

  // Log candidate: an uncorrectable partition, logged as lane 0's copy, else
  // the lowest copy
  tjw_dict_log_pick #(
      .LANES          (LANES),
      .DICT_ADDR_WIDTH(DICT_ADDR_WIDTH),
      .SOURCE         (`TJW_ECC_SOURCE_SCRUB),
      .PLACES         (1)
  ) u_log_pick (
      .low_mask     (repair | persist),
      .high_mask    ({{(COPIES - PARTS) {1'b0}}, lost}),
      .low_kind     (check_result ? `TJW_ECC_KIND_PERSISTENT : `TJW_ECC_KIND_CORRECTED),
      .place_image  (image_reg),
      .copy_syndrome(copy_syndrome),
      .place_addr   (addr_reg),
      .valid        (log_valid),
      .multiple     (log_multiple),
      .entry        (log_entry)
  );

endmodule
