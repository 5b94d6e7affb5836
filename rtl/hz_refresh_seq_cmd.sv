// =============================================================================
// hz_refresh_seq_cmd.sv : command choice of one maintenance sequencer
// =============================================================================

module hz_refresh_seq_cmd
  import hz_pkg::*;
  import hz_refresh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Sequencer state
    input logic                i_issue,
    input seq_job_e            i_job,
    input logic     [BA_W-1:0] i_ba,
    input logic                i_init_pre,
    input logic                i_rfm_go,
    input logic                i_rfm_release,
    input logic                i_ref_yield,

    // Scheduled commands, owed and new
    input logic                  i_slot_ref_owed,
    input logic                  i_slot_ref_first,
    input logic [RFM_OWED_W-1:0] i_slot_rfm_owed,
    input logic                  i_slot_ref,
    input logic                  i_slot_rfm,
    input logic                  i_sched_prea,

    // Open banks and readiness of the rank
    input logic                    i_any_open,
    input logic [BANKS_PER_BG-1:0] i_set_open,
    input logic                    i_rdy_prea,
    input logic                    i_rdy_refab,
    input logic                    i_rdy_rfmab,
    input logic [BANKS_PER_BG-1:0] i_rdy_refsb,
    input logic [BANKS_PER_BG-1:0] i_rdy_presb,

    output seq_req_t o_req,
    output logic     o_slot_head_ref,
    output logic     o_slot_head_rfm
);

  logic     slot_head_ref;
  logic     slot_head_rfm;
  seq_req_t req;

  // The older of two colliding scheduled commands goes first
  always_comb begin
    slot_head_ref = 1'b0;
    slot_head_rfm = 1'b0;
    if (i_slot_ref_owed && (i_slot_ref_first || (i_slot_rfm_owed == '0))) begin
      slot_head_ref = 1'b1;
    end else if (i_slot_rfm_owed != '0) begin
      slot_head_rfm = 1'b1;
    end else if (i_slot_ref) begin
      slot_head_ref = 1'b1;
    end else if (i_slot_rfm) begin
      slot_head_rfm = 1'b1;
    end
  end

  always_comb begin
    req      = '0;
    req.cmd  = CMD_NOP;
    req.prio = CLASS_REF;
    if (i_issue) begin
      case (i_job)
        JOB_INIT: begin
          req.prio = CLASS_INIT;
          if (!i_init_pre && i_rdy_prea) begin
            req.valid = 1'b1;
            req.cmd   = CMD_PREA;
          end
        end
        JOB_RFM: begin
          req.prio = CLASS_RFM;
          if (i_rdy_rfmab) begin
            req.valid = i_rfm_go;
            req.cmd   = CMD_RFMAB;
          end else if (i_any_open && i_rdy_prea) begin
            req.valid = 1'b1;
            req.cmd   = CMD_PREA;
          end
        end
        JOB_REFAB: begin
          if (i_rdy_refab) begin
            req.valid = !i_ref_yield;
            req.cmd   = CMD_REFAB;
          end else if (i_any_open && i_rdy_prea) begin
            req.valid = !i_ref_yield;
            req.cmd   = CMD_PREA;
          end
        end
        JOB_REFSB: begin
          req.ba = i_ba;
          if (i_rdy_refsb[i_ba]) begin
            req.valid = !i_ref_yield;
            req.cmd   = CMD_REFSB;
          end else if (i_set_open[i_ba] && i_rdy_presb[i_ba]) begin
            req.valid = !i_ref_yield;
            req.cmd   = CMD_PRESB;
          end
        end
        // The PREA waits for its fixed point before the slot, so that its
        // cycle depends on the grid and not on the rank's last commands.
        // Released demand RFMs go first. The job turns into the RFM job in
        // the same cycle and requests nothing.
        JOB_SLOT: begin
          req.prio = CLASS_SLOT;
          req.grid = 1'b1;
          if (i_rfm_release) begin
            req.valid = 1'b0;
          end else if (slot_head_ref && i_rdy_refab) begin
            req.valid = 1'b1;
            req.cmd   = CMD_REFAB;
          end else if (slot_head_rfm && i_rdy_rfmab) begin
            req.valid = 1'b1;
            req.cmd   = CMD_RFMAB;
          end else if (i_any_open && i_rdy_prea &&
                       (i_sched_prea || slot_head_ref || slot_head_rfm)) begin
            req.prio  = slot_head_ref || slot_head_rfm ? CLASS_SLOT : CLASS_RFM;
            req.valid = 1'b1;
            req.cmd   = CMD_PREA;
          end
        end
        JOB_NONE: begin
          req.valid = 1'b0;
        end
        default: begin
          req.valid = 1'b0;
        end
      endcase
    end
  end

  assign o_req           = req;
  assign o_slot_head_ref = slot_head_ref;
  assign o_slot_head_rfm = slot_head_rfm;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Readiness gates every command
  a_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                             req.valid |->
                             (((req.cmd == CMD_PREA) && i_rdy_prea) ||
                              ((req.cmd == CMD_REFAB) && i_rdy_refab) ||
                              ((req.cmd == CMD_RFMAB) && i_rdy_rfmab) ||
                              ((req.cmd == CMD_REFSB) && i_rdy_refsb[req.ba]) ||
                              ((req.cmd == CMD_PRESB) && i_rdy_presb[req.ba])));
`endif

endmodule
