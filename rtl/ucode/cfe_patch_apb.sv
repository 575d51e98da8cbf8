// APB4 register file of the patch unit: staging tables, staging RAM port and commit flag.
module cfe_patch_apb
  import cfe_pkg::*;
  import cfe_ucode_pkg::*;
#(
    parameter cfe_cfg_t    Cfg        = CfeDefaultCfg,
    parameter type         apb_req_t  = cfe_apb_req_t,
    parameter type         apb_resp_t = cfe_apb_resp_t,
    parameter int unsigned CamN       = Cfg.patch_cam_entries
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  apb_req_t                       apb_req_i,
    output apb_resp_t                      apb_resp_o,
    input  logic                           swap_i,
    input  cfe_cam_entry_t [     CamN-1:0] cam_active_i,
    output cfe_cam_entry_t [     CamN-1:0] cam_staged_o,
    input  cfe_enc_match_t [EncMatchN-1:0] enc_active_i,
    output cfe_enc_match_t [EncMatchN-1:0] enc_staged_o,
    output logic                           pending_o,
    output logic           [     GenW-1:0] gen_o,
    output logic                           stage_en_o,
    output logic                           stage_we_o,
    output logic           [PatchIdxW-1:0] stage_addr_o,
    output logic           [   UwordW-1:0] stage_wdata_o,
    input  logic           [   UwordW-1:0] stage_rdata_i
);

  localparam int unsigned DataW = 32;
  localparam logic [DataW-1:0] IdValue = 32'hCFE1_0001;
  localparam logic [3:0] FullStrobe = 4'b1111;
  localparam int unsigned ProtSecureBit = 1;

  // OFFSETS
  localparam logic [ApbAddrW-1:0] OffId = 12'h000;
  localparam logic [ApbAddrW-1:0] OffStatus = 12'h004;
  localparam logic [ApbAddrW-1:0] OffCommit = 12'h008;
  localparam logic [ApbAddrW-1:0] OffRamAddr = 12'h010;
  localparam logic [ApbAddrW-1:0] OffRamLo = 12'h014;
  localparam logic [ApbAddrW-1:0] OffRamHi = 12'h018;
  localparam logic [3:0] CamPage = 4'h1;  // 0x100 to 0x1FF
  localparam logic [4:0] EncPage = 5'b0010_0;  // 0x200 to 0x27F
  localparam logic [1:0] EncWordValue = 2'd0;
  localparam logic [1:0] EncWordMask = 2'd1;
  localparam logic [1:0] EncWordEntry = 2'd2;

  // CAM_ADDR and CAM_MAP fields
  localparam int unsigned CamValidBit = 31;
  localparam int unsigned CamDetourBit = 30;
  localparam int unsigned CamLenLsb = 28;
  localparam int unsigned CamRetLsb = 16;
  localparam int unsigned CamTargetLsb = 16;
  localparam int unsigned EncValidBit = 31;

  // STATE
  logic                           ready_q;
  logic                           pending_q;
  logic           [     GenW-1:0] gen_q;
  logic           [PatchIdxW-1:0] ram_addr_q;
  logic           [    DataW-1:0] ram_lo_q;
  cfe_cam_entry_t [     CamN-1:0] cam_q;
  cfe_enc_match_t [EncMatchN-1:0] enc_q;
  // Request held from its setup phase; its select and enable bits are not used
  // verilator lint_off UNUSEDSIGNAL
  apb_req_t                       req_q;
  // verilator lint_on UNUSEDSIGNAL

  // DECODE
  logic           [ ApbAddrW-1:0] addr;
  logic                           setup;
  logic                           access;
  logic                           write;
  logic                           is_id;
  logic                           is_status;
  logic                           is_commit;
  logic                           is_ram_addr;
  logic                           is_ram_lo;
  logic                           is_ram_hi;
  logic                           is_cam;
  logic                           is_enc;
  logic           [          4:0] cam_idx;
  logic                           cam_word;
  logic           [          2:0] enc_idx;
  logic           [          1:0] enc_word;
  logic                           mapped;
  logic                           error;
  logic                           do_write;
  logic                           setup_ram_read;

  assign addr = req_q.paddr;
  assign setup = apb_req_i.psel && !apb_req_i.penable;
  assign access = apb_req_i.psel && apb_req_i.penable && ready_q;
  assign write = req_q.pwrite;
  assign cam_idx = addr[7:3];
  assign cam_word = addr[2];
  assign enc_idx = addr[6:4];
  assign enc_word = addr[3:2];
  assign is_id = addr == OffId;
  assign is_status = addr == OffStatus;
  assign is_commit = addr == OffCommit;
  assign is_ram_addr = addr == OffRamAddr;
  assign is_ram_lo = addr == OffRamLo;
  assign is_ram_hi = addr == OffRamHi;
  assign is_cam = addr[11:8] == CamPage && addr[1:0] == '0 && 32'(cam_idx) < CamN;
  assign is_enc = addr[11:7] == EncPage && addr[1:0] == '0 && enc_word != 2'd3;
  assign mapped      = is_id || is_status || is_commit || is_ram_addr || is_ram_lo || is_ram_hi ||
                       is_cam || is_enc;

  always_comb begin
    error = 1'b0;
    if (req_q.pprot[ProtSecureBit]) begin
      error = 1'b1;
    end else if (write && req_q.pstrb != FullStrobe) begin
      error = 1'b1;
    end else if (!mapped) begin
      error = 1'b1;
    end else if (write && (is_id || is_status)) begin
      error = 1'b1;
    end else if (write && pending_q && !is_commit) begin
      error = 1'b1;
    end else if (write && is_commit && req_q.pwdata[0] && pending_q) begin
      error = 1'b1;
    end
  end

  assign do_write = access && write && !error;

  // STAGING RAM PORT
  // A read is started in the setup phase so that the access phase has its data.
  assign setup_ram_read = setup && !apb_req_i.pwrite &&
                          (apb_req_i.paddr == OffRamLo || apb_req_i.paddr == OffRamHi);
  assign stage_en_o = (do_write && is_ram_hi) || setup_ram_read;
  assign stage_we_o = do_write && is_ram_hi;
  assign stage_addr_o = ram_addr_q;
  assign stage_wdata_o = {req_q.pwdata, ram_lo_q};

  // READ DATA
  logic [DataW-1:0] rdata;

  always_comb begin
    rdata = '0;
    if (is_id) begin
      rdata = IdValue;
    end else if (is_status) begin
      rdata[0]    = pending_q;
      rdata[15:8] = gen_q;
    end else if (is_ram_addr) begin
      rdata[PatchIdxW-1:0] = ram_addr_q;
    end else if (is_ram_lo) begin
      rdata = stage_rdata_i[DataW-1:0];
    end else if (is_ram_hi) begin
      rdata = stage_rdata_i[UwordW-1:DataW];
    end else if (is_cam && !cam_word) begin
      rdata[CamValidBit]           = cam_q[cam_idx].valid;
      rdata[CamDetourBit]          = cam_q[cam_idx].detour;
      rdata[CamLenLsb+:DetourLenW] = cam_q[cam_idx].length;
      rdata[CamRetLsb+:UaddrW]     = cam_q[cam_idx].ret;
      rdata[UaddrW-1:0]            = cam_q[cam_idx].addr;
    end else if (is_cam) begin
      rdata[CamTargetLsb+:PatchIdxW] = {
        cam_q[cam_idx].target[PatchIdxW-1:UcBankW], cam_q[cam_idx].addr[UcBankW-1:0]
      };
      rdata[UaddrW-1:0] = cam_q[cam_idx].mask;
    end else if (is_enc) begin
      unique case (enc_word)
        EncWordValue: rdata = enc_q[enc_idx].value;
        EncWordMask: rdata = enc_q[enc_idx].mask;
        EncWordEntry: begin
          rdata[EncValidBit] = enc_q[enc_idx].valid;
          rdata[UaddrW-1:0]  = enc_q[enc_idx].entry;
        end
        default: ;
      endcase
    end
  end

  // The response depends only on flops: the request held from the setup phase,
  // the registers and the staging RAM output.
  always_comb begin
    apb_resp_o         = '0;
    apb_resp_o.pready  = ready_q;
    apb_resp_o.pslverr = error;
    apb_resp_o.prdata  = (!write && !error) ? rdata : '0;
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q    <= 1'b0;
      pending_q  <= 1'b0;
      gen_q      <= '0;
      ram_addr_q <= '0;
      ram_lo_q   <= '0;
      cam_q      <= '0;
      enc_q      <= '0;
      req_q      <= '0;
    end else begin
      ready_q <= 1'b1;
      if (setup) begin
        req_q <= apb_req_i;
      end
      if (swap_i) begin
        pending_q <= 1'b0;
        gen_q     <= gen_q + GenW'(1);
        cam_q     <= cam_active_i;
        enc_q     <= enc_active_i;
      end else if (do_write) begin
        if (is_commit && req_q.pwdata[0]) begin
          pending_q <= 1'b1;
        end
        if (is_ram_addr) begin
          ram_addr_q <= req_q.pwdata[PatchIdxW-1:0];
        end
        if (is_ram_lo) begin
          ram_lo_q <= req_q.pwdata;
        end
        if (is_ram_hi) begin
          ram_addr_q <= ram_addr_q + PatchIdxW'(1);
        end
        if (is_cam && !cam_word) begin
          cam_q[cam_idx].valid  <= req_q.pwdata[CamValidBit];
          cam_q[cam_idx].detour <= req_q.pwdata[CamDetourBit];
          cam_q[cam_idx].length <= req_q.pwdata[CamLenLsb+:DetourLenW];
          cam_q[cam_idx].ret    <= req_q.pwdata[CamRetLsb+:UaddrW];
          cam_q[cam_idx].addr   <= req_q.pwdata[UaddrW-1:0];
        end
        if (is_cam && cam_word) begin
          cam_q[cam_idx].target <= {
            req_q.pwdata[CamTargetLsb+UcBankW+:PatchIdxW-UcBankW], UcBankW'(0)
          };
          cam_q[cam_idx].mask <= req_q.pwdata[UaddrW-1:0];
        end
        if (is_enc) begin
          unique case (enc_word)
            EncWordValue: enc_q[enc_idx].value <= req_q.pwdata;
            EncWordMask: enc_q[enc_idx].mask <= req_q.pwdata;
            EncWordEntry: begin
              enc_q[enc_idx].valid <= req_q.pwdata[EncValidBit];
              enc_q[enc_idx].entry <= req_q.pwdata[UaddrW-1:0];
            end
            default: ;
          endcase
        end
      end
    end
  end

  assign cam_staged_o = cam_q;
  assign enc_staged_o = enc_q;
  assign pending_o    = pending_q;
  assign gen_o        = gen_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_penable_psel :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_req_i.penable |-> apb_req_i.psel);

  a_setup_to_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    setup |=> apb_req_i.psel && apb_req_i.penable);

  a_access_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_req_i.psel && apb_req_i.penable && !ready_q
    |=> $stable(
      apb_req_i.paddr
  ) && $stable(
      apb_req_i.pwrite
  ) && $stable(
      apb_req_i.pwdata
  ));

  a_setup_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) setup |=> $stable(
      apb_req_i.paddr
  ) && $stable(
      apb_req_i.pwrite
  ));

  a_swap_needs_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) swap_i |-> pending_q);

  a_no_staging_write_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q && do_write |-> is_commit);
`endif

endmodule
