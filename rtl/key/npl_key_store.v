module npl_key_store #(
    parameter SESSIONS = 8
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                clear,
    input  wire                root_wr,
    input  wire [         1:0] root_widx,
    input  wire [        31:0] root_wdata,
    output wire                root_valid,
    output wire [       127:0] root_key,
    input  wire                epoch_wr,
    input  wire [         2:0] epoch_sess,
    input  wire [        31:0] epoch_value,
    output wire                epoch_fresh,
    input  wire                pend_begin,
    input  wire                pend_wr,
    input  wire [         2:0] pend_sess,
    input  wire [         2:0] pend_index,
    input  wire [       127:0] pend_data,
    input  wire                pend_commit,
    input  wire [SESSIONS-1:0] blk_bound,
    input  wire [SESSIONS-1:0] act_drop,
    input  wire [         2:0] rd_sess,
    input  wire [         1:0] rd_kind,
    output wire [       127:0] rd_key,
    output wire [        95:0] rd_upper,
    output wire                rd_active,
    output wire                rd_served,
    output wire [        31:0] rd_floor,
    input  wire                ctr_wr,
    input  wire [         2:0] ctr_sess,
    input  wire [        31:0] ctr_value,
    input  wire [         2:0] floor_sess,
    output wire                floor_active,
    output wire                floor_served,
    output wire [        31:0] floor_value,
    input  wire                floor_wr,
    input  wire [        31:0] floor_new,
    output wire [SESSIONS-1:0] pend_valid,
    output wire [SESSIONS-1:0] act_valid,
    output wire [SESSIONS-1:0] exhausted
);

  `include "npl_defs.vh"
  `include "npl_key_regs.vh"

  localparam [2:0] OUT_STS = 3'd1;
  localparam [2:0] OUT_HOP = 3'd2;
  localparam [2:0] OUT_CONT = 3'd3;
  localparam [2:0] OUT_UPPER = 3'd4;
  localparam [2:0] OUT_MSG = 3'd5;
  localparam [31:0] CTR_LAST = 32'hFFFF_FFFF;
  localparam [3:0] SESS_LIMIT = SESSIONS[3:0];
  localparam INDEX_W = (SESSIONS > 1) ? $clog2(SESSIONS) : 1;

  reg [127:0] root_q;
  reg [3:0] root_mask_q;
  reg root_valid_q;

  reg [SESSIONS-1:0] epoch_used_q;
  reg [31:0] epoch_last_q[0:SESSIONS-1];

  reg [127:0] pend_sts_q[0:SESSIONS-1];
  reg [127:0] pend_hop_q[0:SESSIONS-1];
  reg [127:0] pend_cont_q[0:SESSIONS-1];
  reg [127:0] pend_msg_q[0:SESSIONS-1];
  reg [95:0] pend_upper_q[0:SESSIONS-1];
  reg [SESSIONS-1:0] pend_valid_q;

  reg [127:0] act_sts_q[0:SESSIONS-1];
  reg [127:0] act_hop_q[0:SESSIONS-1];
  reg [127:0] act_cont_q[0:SESSIONS-1];
  reg [127:0] act_msg_q[0:SESSIONS-1];
  reg [95:0] act_upper_q[0:SESSIONS-1];
  reg [SESSIONS-1:0] act_valid_q;

  reg [SESSIONS-1:0] served_q;
  reg [31:0] floor_q[0:SESSIONS-1];

  wire [3:0] root_mask_next;
  wire root_load_done;
  wire [SESSIONS-1:0] activate;
  wire [INDEX_W-1:0] rd_index;
  wire [INDEX_W-1:0] epoch_index;
  wire [INDEX_W-1:0] floor_index;
  wire [INDEX_W-1:0] pend_slot;
  wire [INDEX_W-1:0] ctr_slot;
  wire same_session;
  wire [31:0] merged_value;
  reg [127:0] rd_key_mux;
  integer s;

  // out-of-range sessions read entry 0, callers refuse them first
  assign rd_index = ({1'b0, rd_sess} < SESS_LIMIT) ? rd_sess[INDEX_W-1:0] : {INDEX_W{1'b0}};
  assign epoch_index = ({1'b0, epoch_sess} < SESS_LIMIT) ? epoch_sess[INDEX_W-1:0] : {INDEX_W{1'b0}};
  assign floor_index = ({1'b0, floor_sess} < SESS_LIMIT) ? floor_sess[INDEX_W-1:0] : {INDEX_W{1'b0}};
  assign pend_slot = ({1'b0, pend_sess} < SESS_LIMIT) ? pend_sess[INDEX_W-1:0] : {INDEX_W{1'b0}};
  assign ctr_slot = ({1'b0, ctr_sess} < SESS_LIMIT) ? ctr_sess[INDEX_W-1:0] : {INDEX_W{1'b0}};

  // root key, word 0 holds bits 127:96
  assign root_mask_next = root_mask_q | (4'b0001 << root_widx);
  assign root_load_done = root_wr && (root_mask_next == 4'b1111);
  assign root_valid = root_valid_q;
  assign root_key = root_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_q <= 128'd0;
      root_mask_q <= 4'd0;
      root_valid_q <= 1'b0;
    end else if (clear) begin
      root_q <= 128'd0;
      root_mask_q <= 4'd0;
      root_valid_q <= 1'b0;
    end else if (root_wr) begin
      root_q[127-32*root_widx-:32] <= root_wdata;
      root_mask_q <= root_load_done ? 4'd0 : root_mask_next;
      root_valid_q <= root_load_done;
    end
  end

  // used epochs, one increasing record per session and root-key load
  assign epoch_fresh = !epoch_used_q[epoch_index] || (epoch_value > epoch_last_q[epoch_index]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_used_q <= {SESSIONS{1'b0}};
      for (s = 0; s < SESSIONS; s = s + 1) epoch_last_q[s] <= 32'd0;
    end else if (clear || root_load_done) begin
      epoch_used_q <= {SESSIONS{1'b0}};
      for (s = 0; s < SESSIONS; s = s + 1) epoch_last_q[s] <= 32'd0;
    end else if (epoch_wr) begin
      epoch_used_q[epoch_index] <= 1'b1;
      epoch_last_q[epoch_index] <= epoch_value;
    end
  end

  // pending and active sets
  assign activate   = blk_bound & pend_valid_q;
  assign pend_valid = pend_valid_q;
  assign act_valid  = act_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid_q <= {SESSIONS{1'b0}};
      act_valid_q  <= {SESSIONS{1'b0}};
      for (s = 0; s < SESSIONS; s = s + 1) begin
        pend_sts_q[s] <= 128'd0;
        pend_hop_q[s] <= 128'd0;
        pend_cont_q[s] <= 128'd0;
        pend_msg_q[s] <= 128'd0;
        pend_upper_q[s] <= 96'd0;
        act_sts_q[s] <= 128'd0;
        act_hop_q[s] <= 128'd0;
        act_cont_q[s] <= 128'd0;
        act_msg_q[s] <= 128'd0;
        act_upper_q[s] <= 96'd0;
      end
    end else if (clear) begin
      pend_valid_q <= {SESSIONS{1'b0}};
      act_valid_q  <= {SESSIONS{1'b0}};
      for (s = 0; s < SESSIONS; s = s + 1) begin
        pend_sts_q[s] <= 128'd0;
        pend_hop_q[s] <= 128'd0;
        pend_cont_q[s] <= 128'd0;
        pend_msg_q[s] <= 128'd0;
        pend_upper_q[s] <= 96'd0;
        act_sts_q[s] <= 128'd0;
        act_hop_q[s] <= 128'd0;
        act_cont_q[s] <= 128'd0;
        act_msg_q[s] <= 128'd0;
        act_upper_q[s] <= 96'd0;
      end
    end else begin
      for (s = 0; s < SESSIONS; s = s + 1) begin
        if (activate[s]) begin
          act_sts_q[s] <= pend_sts_q[s];
          act_hop_q[s] <= pend_hop_q[s];
          act_cont_q[s] <= pend_cont_q[s];
          act_msg_q[s] <= pend_msg_q[s];
          act_upper_q[s] <= pend_upper_q[s];
          act_valid_q[s] <= 1'b1;
          pend_valid_q[s] <= 1'b0;
        end
      end
      for (s = 0; s < SESSIONS; s = s + 1) begin
        if (act_drop[s]) act_valid_q[s] <= 1'b0;
      end
      if (pend_begin) pend_valid_q[pend_slot] <= 1'b0;
      if (pend_commit) pend_valid_q[pend_slot] <= 1'b1;
      if (pend_wr) begin
        case (pend_index)
          OUT_STS:   pend_sts_q[pend_slot] <= pend_data;
          OUT_HOP:   pend_hop_q[pend_slot] <= pend_data;
          OUT_CONT:  pend_cont_q[pend_slot] <= pend_data;
          OUT_UPPER: pend_upper_q[pend_slot] <= pend_data[127:32];
          OUT_MSG:   pend_msg_q[pend_slot] <= pend_data;
          default:   ;
        endcase
      end
    end
  end

  // key read for the issue stage
  always @(*) begin
    case (rd_kind)
      NPL_KIND_STS: rd_key_mux = act_sts_q[rd_index];
      NPL_KIND_HOP: rd_key_mux = act_hop_q[rd_index];
      NPL_KIND_CONT: rd_key_mux = act_cont_q[rd_index];
      default: rd_key_mux = act_msg_q[rd_index];
    endcase
  end

  assign rd_key = rd_key_mux;
  assign rd_upper = act_upper_q[rd_index];
  assign rd_active = act_valid_q[rd_index];
  assign rd_served = served_q[rd_index];
  assign rd_floor = floor_q[rd_index];

  assign floor_active = act_valid_q[floor_index];
  assign floor_served = served_q[floor_index];
  assign floor_value = floor_q[floor_index];

  // counter floors, reset when a new set becomes active
  assign same_session = ctr_wr && floor_wr && (ctr_sess == floor_sess);
  assign merged_value = (floor_new > ctr_value) ? floor_new : ctr_value;

  genvar g;
  generate
    for (g = 0; g < SESSIONS; g = g + 1) begin : g_exhausted
      assign exhausted[g] = served_q[g] && (floor_q[g] == CTR_LAST);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      served_q <= {SESSIONS{1'b0}};
      for (s = 0; s < SESSIONS; s = s + 1) floor_q[s] <= 32'd0;
    end else if (clear) begin
      served_q <= {SESSIONS{1'b0}};
      for (s = 0; s < SESSIONS; s = s + 1) floor_q[s] <= 32'd0;
    end else begin
      if (ctr_wr) begin
        served_q[ctr_slot] <= 1'b1;
        floor_q[ctr_slot]  <= same_session ? merged_value : ctr_value;
      end
      if (floor_wr && !same_session) begin
        served_q[floor_index] <= 1'b1;
        floor_q[floor_index]  <= floor_new;
      end
      for (s = 0; s < SESSIONS; s = s + 1) begin
        if (activate[s]) begin
          served_q[s] <= 1'b0;
          floor_q[s]  <= 32'd0;
        end
      end
    end
  end

endmodule
