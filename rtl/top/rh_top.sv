module rh_top
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault,
    parameter type axi_req_t = logic,
    parameter type axi_rsp_t = logic,
    parameter type axil_req_t = logic,
    parameter type axil_rsp_t = logic
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  axil_req_t reg_req_i,
    output axil_rsp_t reg_rsp_o,
    output axi_req_t  axi_req_o,
    input  axi_rsp_t  axi_rsp_i,
    output logic      irq_o
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned FanIn = Cfg.fan_in;
  localparam int unsigned Nodes = FanIn - 1;
  localparam int unsigned BeatBits = rh_beat_bits(Cfg);
  localparam int unsigned BeatBytes = rh_beat_bytes(Cfg);
  localparam int unsigned Clients = 4;
  localparam int unsigned Units = 8;
  localparam int unsigned WordPorts = RhEngineWordPorts;
  localparam int unsigned TieItems = rh_tie_items(Cfg);

  // quiet report order
  localparam int unsigned QuietExtract = 0;
  localparam int unsigned QuietRungen = 1;
  localparam int unsigned QuietFetch = 2;
  localparam int unsigned QuietMtree = 3;
  localparam int unsigned QuietTiebreak = 4;
  localparam int unsigned QuietWrite = 5;
  localparam int unsigned QuietCheck = 6;
  localparam int unsigned QuietGather = 7;

  logic rst_n;

  rh_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // read clients
  logic               [  Clients-1:0]                                 rd_req_valid;
  logic               [  Clients-1:0]                                 rd_req_ready;
  rh_mem_req_t        [  Clients-1:0]                                 rd_req;
  logic               [  Clients-1:0]                                 rd_rsp_valid;
  rh_rd_rsp_t                                                         rd_rsp;
  logic               [ BeatBits-1:0]                                 rd_data;

  // write clients
  logic               [  Clients-1:0]                                 wr_req_valid;
  logic               [  Clients-1:0]                                 wr_req_ready;
  rh_mem_req_t        [  Clients-1:0]                                 wr_req;
  logic               [  Clients-1:0]                                 wr_data_valid;
  logic               [  Clients-1:0]                                 wr_data_ready;
  logic               [  Clients-1:0][     BeatBits-1:0]              wr_data;
  logic               [  Clients-1:0][    BeatBytes-1:0]              wr_strb;
  logic               [  Clients-1:0]                                 wr_data_last;
  logic               [  Clients-1:0]                                 wr_rsp_valid;
  rh_wr_rsp_t                                                         wr_rsp;

  // guard faults
  logic               [          1:0]                                 fault_valid;
  logic               [          1:0][      RhSlotW-1:0]              fault_slot;
  logic               [          1:0][              3:0]              fault_unit;
  logic                                                               rd_idle;
  logic               [  RhSlots-1:0]                                 rd_pending;
  logic                                                               wr_idle;

  // host and sequencer
  logic                                                               desc_valid;
  logic                                                               desc_ready;
  rh_desc_t                                                           desc;
  logic                                                               slot_free;
  logic                                                               cpl_valid;
  logic                                                               cpl_ready;
  rh_cpl_t                                                            cpl;
  logic                                                               abort_valid;
  logic               [         31:0]                                 abort_tag;
  logic                                                               abort_miss;
  rh_global_t                                                         global_settings;
  logic               [  RhSlots-1:0]                                 slots_busy;
  rh_slot_windows_t   [  RhSlots-1:0]                                 windows;
  logic               [  RhSlots-1:0][              5:0]              slot_key_len;
  logic               [  RhSlots-1:0][              1:0]              slot_rec_code;
  logic               [          7:0]                                 perf_records;
  logic                                                               perf_wr_idle;

  // unit commands
  logic                                                               extract_cmd_valid;
  logic                                                               extract_cmd_ready;
  rh_extract_cmd_t                                                    extract_cmd;
  logic                                                               rungen_cmd_valid;
  logic                                                               rungen_cmd_ready;
  rh_rungen_cmd_t                                                     rungen_cmd;
  logic                                                               fetch_cmd_valid;
  logic                                                               fetch_cmd_ready;
  rh_group_cmd_t                                                      fetch_cmd;
  logic                                                               write_cmd_valid;
  logic                                                               write_cmd_ready;
  rh_group_cmd_t                                                      write_cmd;
  logic                                                               check_cmd_valid;
  logic                                                               check_cmd_ready;
  rh_check_cmd_t                                                      check_cmd;
  logic                                                               gather_cmd_valid;
  logic                                                               gather_cmd_ready;
  rh_gather_cmd_t                                                     gather_cmd;

  // unit reports
  logic                                                               extract_rpt_valid;
  rh_extract_report_t                                                 extract_rpt;
  logic                                                               rungen_rpt_valid;
  rh_report_t                                                         rungen_rpt;
  logic                                                               fetch_rpt_valid;
  rh_report_t                                                         fetch_rpt;
  logic                                                               write_rpt_valid;
  rh_report_t                                                         write_rpt;
  logic                                                               check_rpt_valid;
  rh_extract_report_t                                                 check_rpt;
  logic                                                               gather_rpt_valid;
  rh_report_t                                                         gather_rpt;

  // abort and drain
  logic                                                               kill_valid;
  logic               [  RhSlotW-1:0]                                 kill_slot;
  logic               [    Units-1:0]                                 quiet_valid;
  logic               [    Units-1:0][      RhSlotW-1:0]              quiet_slot;

  // key stream
  logic                                                               key_valid;
  logic                                                               key_ready;
  rh_key_rec_t        [    Lanes-1:0]                                 key_recs;
  logic               [    Lanes-1:0]                                 key_mask;
  logic               [  RhSlotW-1:0]                                 key_slot;
  logic                                                               key_last;

  // leaves
  logic               [    FanIn-1:0]                                 leaf_valid;
  logic               [    FanIn-1:0]                                 leaf_ready;
  logic               [    FanIn-1:0]                                 leaf_end;
  logic               [    FanIn-1:0][      RhSlotW-1:0]              leaf_slot;
  rh_tree_rec_t       [    FanIn-1:0][        Lanes-1:0]              leaf_recs;

  // root
  logic                                                               root_valid;
  logic                                                               root_ready;
  logic                                                               root_end;
  logic               [  RhSlotW-1:0]                                 root_slot;
  rh_tree_rec_t       [    Lanes-1:0]                                 root_recs;

  // tie requests and replies
  logic               [    Nodes-1:0]                                 tie_req_valid;
  logic               [    Nodes-1:0]                                 tie_req_ready;
  rh_tie_hdr_t        [    Nodes-1:0]                                 tie_req_hdr;
  rh_tie_item_t       [    Nodes-1:0][     TieItems-1:0]              tie_req_items;
  logic               [RhEngines-1:0]                                 tie_rsp_valid;
  rh_tie_rsp_t        [RhEngines-1:0]                                 tie_rsp;
  logic               [RhEngines-1:0][     TieItems-1:0][RhRankW-1:0] tie_rsp_rank;

  // engine word ports
  logic               [WordPorts-1:0]                                 word_req_valid;
  rh_word_req_t       [WordPorts-1:0]                                 word_req;
  rh_word_credit_t    [WordPorts-1:0]                                 word_credit;
  logic               [WordPorts-1:0]                                 word_rsp_valid;
  rh_word_rsp_t       [WordPorts-1:0]                                 word_rsp;

  // write granule ports
  logic               [    Lanes-1:0]                                 granule_req_valid;
  rh_granule_req_t    [    Lanes-1:0]                                 granule_req;
  logic               [    Lanes-1:0][RhWordCreditW-1:0]              granule_credit;
  logic               [    Lanes-1:0]                                 granule_rsp_valid;
  logic               [    Lanes-1:0][            127:0]              granule_rsp;

  // entry release
  logic               [    Lanes-1:0]                                 free_valid;
  rh_free_t           [    Lanes-1:0]                                 free;

  // joined records to the checker
  logic                                                               chk_valid;
  logic                                                               chk_ready;
  logic               [  RhSlotW-1:0]                                 chk_slot;
  logic               [    Lanes-1:0]                                 chk_mask;
  rh_joined_t         [    Lanes-1:0]                                 chk_recs;
  logic                                                               chk_last;

  // memory masters; each mux drives only its own channels of the request struct
  axi_req_t                                                           rd_axi_req;
  // verilator lint_off UNUSEDSIGNAL
  axi_req_t                                                           wr_axi_req;
  // verilator lint_on UNUSEDSIGNAL

  rh_host #(
      .Cfg       (Cfg),
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t)
  ) u_host (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .reg_req_i      (reg_req_i),
      .reg_rsp_o      (reg_rsp_o),
      .irq_o          (irq_o),
      .rd_req_valid_o (rd_req_valid[RdClientHost]),
      .rd_req_ready_i (rd_req_ready[RdClientHost]),
      .rd_req_o       (rd_req[RdClientHost]),
      .rd_rsp_valid_i (rd_rsp_valid[RdClientHost]),
      .rd_rsp_i       (rd_rsp),
      .rd_data_i      (rd_data),
      .wr_req_valid_o (wr_req_valid[WrClientHost]),
      .wr_req_ready_i (wr_req_ready[WrClientHost]),
      .wr_req_o       (wr_req[WrClientHost]),
      .wr_data_valid_o(wr_data_valid[WrClientHost]),
      .wr_data_ready_i(wr_data_ready[WrClientHost]),
      .wr_data_o      (wr_data[WrClientHost]),
      .wr_strb_o      (wr_strb[WrClientHost]),
      .wr_data_last_o (wr_data_last[WrClientHost]),
      .wr_rsp_valid_i (wr_rsp_valid[WrClientHost]),
      .wr_rsp_i       (wr_rsp),
      .desc_valid_o   (desc_valid),
      .desc_ready_i   (desc_ready),
      .desc_o         (desc),
      .slot_free_i    (slot_free),
      .cpl_valid_i    (cpl_valid),
      .cpl_ready_o    (cpl_ready),
      .cpl_i          (cpl),
      .abort_valid_o  (abort_valid),
      .abort_tag_o    (abort_tag),
      .abort_miss_i   (abort_miss),
      .global_o       (global_settings),
      .slots_busy_i   (slots_busy),
      .mem_idle_i     (rd_idle && wr_idle),
      .perf_records_i (perf_records),
      .perf_wr_idle_i (perf_wr_idle)
  );

  rh_jobseq #(
      .Cfg(Cfg)
  ) u_jobseq (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .desc_valid_i       (desc_valid),
      .desc_ready_o       (desc_ready),
      .desc_i             (desc),
      .slot_free_o        (slot_free),
      .global_i           (global_settings),
      .cpl_valid_o        (cpl_valid),
      .cpl_ready_i        (cpl_ready),
      .cpl_o              (cpl),
      .abort_valid_i      (abort_valid),
      .abort_tag_i        (abort_tag),
      .abort_miss_o       (abort_miss),
      .slots_busy_o       (slots_busy),
      .windows_o          (windows),
      .slot_key_len_o     (slot_key_len),
      .slot_rec_code_o    (slot_rec_code),
      .extract_cmd_valid_o(extract_cmd_valid),
      .extract_cmd_ready_i(extract_cmd_ready),
      .extract_cmd_o      (extract_cmd),
      .rungen_cmd_valid_o (rungen_cmd_valid),
      .rungen_cmd_ready_i (rungen_cmd_ready),
      .rungen_cmd_o       (rungen_cmd),
      .fetch_cmd_valid_o  (fetch_cmd_valid),
      .fetch_cmd_ready_i  (fetch_cmd_ready),
      .fetch_cmd_o        (fetch_cmd),
      .write_cmd_valid_o  (write_cmd_valid),
      .write_cmd_ready_i  (write_cmd_ready),
      .write_cmd_o        (write_cmd),
      .check_cmd_valid_o  (check_cmd_valid),
      .check_cmd_ready_i  (check_cmd_ready),
      .check_cmd_o        (check_cmd),
      .gather_cmd_valid_o (gather_cmd_valid),
      .gather_cmd_ready_i (gather_cmd_ready),
      .gather_cmd_o       (gather_cmd),
      .extract_rpt_valid_i(extract_rpt_valid),
      .extract_rpt_i      (extract_rpt),
      .rungen_rpt_valid_i (rungen_rpt_valid),
      .rungen_rpt_i       (rungen_rpt),
      .fetch_rpt_valid_i  (fetch_rpt_valid),
      .fetch_rpt_i        (fetch_rpt),
      .write_rpt_valid_i  (write_rpt_valid),
      .write_rpt_i        (write_rpt),
      .check_rpt_valid_i  (check_rpt_valid),
      .check_rpt_i        (check_rpt),
      .gather_rpt_valid_i (gather_rpt_valid),
      .gather_rpt_i       (gather_rpt),
      .fault_valid_i      (fault_valid),
      .fault_slot_i       (fault_slot),
      .fault_unit_i       (fault_unit),
      .kill_valid_o       (kill_valid),
      .kill_slot_o        (kill_slot),
      .quiet_valid_i      (quiet_valid),
      .quiet_slot_i       (quiet_slot),
      .rd_pending_i       (rd_pending)
  );

  rh_extract #(
      .Cfg(Cfg)
  ) u_extract (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .cmd_valid_i   (extract_cmd_valid),
      .cmd_ready_o   (extract_cmd_ready),
      .cmd_i         (extract_cmd),
      .rd_req_valid_o(rd_req_valid[RdClientExtract]),
      .rd_req_ready_i(rd_req_ready[RdClientExtract]),
      .rd_req_o      (rd_req[RdClientExtract]),
      .rd_rsp_valid_i(rd_rsp_valid[RdClientExtract]),
      .rd_rsp_i      (rd_rsp),
      .rd_data_i     (rd_data),
      .key_valid_o   (key_valid),
      .key_ready_i   (key_ready),
      .key_recs_o    (key_recs),
      .key_mask_o    (key_mask),
      .key_slot_o    (key_slot),
      .key_last_o    (key_last),
      .rpt_valid_o   (extract_rpt_valid),
      .rpt_o         (extract_rpt),
      .kill_valid_i  (kill_valid),
      .kill_slot_i   (kill_slot),
      .quiet_valid_o (quiet_valid[QuietExtract]),
      .quiet_slot_o  (quiet_slot[QuietExtract])
  );

  rh_rungen #(
      .Cfg(Cfg)
  ) u_rungen (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .cmd_valid_i    (rungen_cmd_valid),
      .cmd_ready_o    (rungen_cmd_ready),
      .cmd_i          (rungen_cmd),
      .key_valid_i    (key_valid),
      .key_ready_o    (key_ready),
      .key_recs_i     (key_recs),
      .key_mask_i     (key_mask),
      .key_slot_i     (key_slot),
      .key_last_i     (key_last),
      .wr_req_valid_o (wr_req_valid[WrClientRungen]),
      .wr_req_ready_i (wr_req_ready[WrClientRungen]),
      .wr_req_o       (wr_req[WrClientRungen]),
      .wr_data_valid_o(wr_data_valid[WrClientRungen]),
      .wr_data_ready_i(wr_data_ready[WrClientRungen]),
      .wr_data_o      (wr_data[WrClientRungen]),
      .wr_strb_o      (wr_strb[WrClientRungen]),
      .wr_data_last_o (wr_data_last[WrClientRungen]),
      .wr_rsp_valid_i (wr_rsp_valid[WrClientRungen]),
      .wr_rsp_i       (wr_rsp),
      .rpt_valid_o    (rungen_rpt_valid),
      .rpt_o          (rungen_rpt),
      .kill_valid_i   (kill_valid),
      .kill_slot_i    (kill_slot),
      .quiet_valid_o  (quiet_valid[QuietRungen]),
      .quiet_slot_o   (quiet_slot[QuietRungen])
  );

  rh_fetch #(
      .Cfg(Cfg)
  ) u_fetch (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .cmd_valid_i        (fetch_cmd_valid),
      .cmd_ready_o        (fetch_cmd_ready),
      .cmd_i              (fetch_cmd),
      .rd_req_valid_o     (rd_req_valid[RdClientFetch]),
      .rd_req_ready_i     (rd_req_ready[RdClientFetch]),
      .rd_req_o           (rd_req[RdClientFetch]),
      .rd_rsp_valid_i     (rd_rsp_valid[RdClientFetch]),
      .rd_rsp_i           (rd_rsp),
      .rd_data_i          (rd_data),
      .leaf_valid_o       (leaf_valid),
      .leaf_ready_i       (leaf_ready),
      .leaf_end_o         (leaf_end),
      .leaf_slot_o        (leaf_slot),
      .leaf_recs_o        (leaf_recs),
      .word_req_valid_i   (word_req_valid),
      .word_req_i         (word_req),
      .word_credit_o      (word_credit),
      .word_rsp_valid_o   (word_rsp_valid),
      .word_rsp_o         (word_rsp),
      .granule_req_valid_i(granule_req_valid),
      .granule_req_i      (granule_req),
      .granule_credit_o   (granule_credit),
      .granule_rsp_valid_o(granule_rsp_valid),
      .granule_rsp_o      (granule_rsp),
      .free_valid_i       (free_valid),
      .free_i             (free),
      .rpt_valid_o        (fetch_rpt_valid),
      .rpt_o              (fetch_rpt),
      .kill_valid_i       (kill_valid),
      .kill_slot_i        (kill_slot),
      .quiet_valid_o      (quiet_valid[QuietFetch]),
      .quiet_slot_o       (quiet_slot[QuietFetch])
  );

  rh_mtree #(
      .Cfg(Cfg)
  ) u_mtree (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .leaf_valid_i   (leaf_valid),
      .leaf_ready_o   (leaf_ready),
      .leaf_end_i     (leaf_end),
      .leaf_slot_i    (leaf_slot),
      .leaf_recs_i    (leaf_recs),
      .root_valid_o   (root_valid),
      .root_ready_i   (root_ready),
      .root_end_o     (root_end),
      .root_slot_o    (root_slot),
      .root_recs_o    (root_recs),
      .slot_key_len_i (slot_key_len),
      .tie_req_valid_o(tie_req_valid),
      .tie_req_ready_i(tie_req_ready),
      .tie_req_hdr_o  (tie_req_hdr),
      .tie_req_items_o(tie_req_items),
      .tie_rsp_valid_i(tie_rsp_valid),
      .tie_rsp_i      (tie_rsp),
      .tie_rsp_rank_i (tie_rsp_rank),
      .kill_valid_i   (kill_valid),
      .kill_slot_i    (kill_slot),
      .quiet_valid_o  (quiet_valid[QuietMtree]),
      .quiet_slot_o   (quiet_slot[QuietMtree])
  );

  rh_tiebreak #(
      .Cfg(Cfg)
  ) u_tiebreak (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .tie_req_valid_i (tie_req_valid),
      .tie_req_ready_o (tie_req_ready),
      .tie_req_hdr_i   (tie_req_hdr),
      .tie_req_items_i (tie_req_items),
      .tie_rsp_valid_o (tie_rsp_valid),
      .tie_rsp_o       (tie_rsp),
      .tie_rsp_rank_o  (tie_rsp_rank),
      .slot_rec_code_i (slot_rec_code),
      .word_req_valid_o(word_req_valid),
      .word_req_o      (word_req),
      .word_credit_i   (word_credit),
      .word_rsp_valid_i(word_rsp_valid),
      .word_rsp_i      (word_rsp),
      .kill_valid_i    (kill_valid),
      .kill_slot_i     (kill_slot),
      .quiet_valid_o   (quiet_valid[QuietTiebreak]),
      .quiet_slot_o    (quiet_slot[QuietTiebreak])
  );

  rh_write #(
      .Cfg(Cfg)
  ) u_write (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .cmd_valid_i        (write_cmd_valid),
      .cmd_ready_o        (write_cmd_ready),
      .cmd_i              (write_cmd),
      .root_valid_i       (root_valid),
      .root_ready_o       (root_ready),
      .root_end_i         (root_end),
      .root_slot_i        (root_slot),
      .root_recs_i        (root_recs),
      .granule_req_valid_o(granule_req_valid),
      .granule_req_o      (granule_req),
      .granule_credit_i   (granule_credit),
      .granule_rsp_valid_i(granule_rsp_valid),
      .granule_rsp_i      (granule_rsp),
      .free_valid_o       (free_valid),
      .free_o             (free),
      .wr_req_valid_o     (wr_req_valid[WrClientWrite]),
      .wr_req_ready_i     (wr_req_ready[WrClientWrite]),
      .wr_req_o           (wr_req[WrClientWrite]),
      .wr_data_valid_o    (wr_data_valid[WrClientWrite]),
      .wr_data_ready_i    (wr_data_ready[WrClientWrite]),
      .wr_data_o          (wr_data[WrClientWrite]),
      .wr_strb_o          (wr_strb[WrClientWrite]),
      .wr_data_last_o     (wr_data_last[WrClientWrite]),
      .wr_rsp_valid_i     (wr_rsp_valid[WrClientWrite]),
      .wr_rsp_i           (wr_rsp),
      .chk_valid_o        (chk_valid),
      .chk_ready_i        (chk_ready),
      .chk_slot_o         (chk_slot),
      .chk_mask_o         (chk_mask),
      .chk_recs_o         (chk_recs),
      .chk_last_o         (chk_last),
      .rpt_valid_o        (write_rpt_valid),
      .rpt_o              (write_rpt),
      .perf_records_o     (perf_records),
      .kill_valid_i       (kill_valid),
      .kill_slot_i        (kill_slot),
      .quiet_valid_o      (quiet_valid[QuietWrite]),
      .quiet_slot_o       (quiet_slot[QuietWrite])
  );

  rh_check #(
      .Cfg(Cfg)
  ) u_check (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .cmd_valid_i  (check_cmd_valid),
      .cmd_ready_o  (check_cmd_ready),
      .cmd_i        (check_cmd),
      .chk_valid_i  (chk_valid),
      .chk_ready_o  (chk_ready),
      .chk_slot_i   (chk_slot),
      .chk_mask_i   (chk_mask),
      .chk_recs_i   (chk_recs),
      .chk_last_i   (chk_last),
      .rpt_valid_o  (check_rpt_valid),
      .rpt_o        (check_rpt),
      .kill_valid_i (kill_valid),
      .kill_slot_i  (kill_slot),
      .quiet_valid_o(quiet_valid[QuietCheck]),
      .quiet_slot_o (quiet_slot[QuietCheck])
  );

  rh_gather #(
      .Cfg(Cfg)
  ) u_gather (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .cmd_valid_i    (gather_cmd_valid),
      .cmd_ready_o    (gather_cmd_ready),
      .cmd_i          (gather_cmd),
      .rd_req_valid_o (rd_req_valid[RdClientGather]),
      .rd_req_ready_i (rd_req_ready[RdClientGather]),
      .rd_req_o       (rd_req[RdClientGather]),
      .rd_rsp_valid_i (rd_rsp_valid[RdClientGather]),
      .rd_rsp_i       (rd_rsp),
      .rd_data_i      (rd_data),
      .wr_req_valid_o (wr_req_valid[WrClientGather]),
      .wr_req_ready_i (wr_req_ready[WrClientGather]),
      .wr_req_o       (wr_req[WrClientGather]),
      .wr_data_valid_o(wr_data_valid[WrClientGather]),
      .wr_data_ready_i(wr_data_ready[WrClientGather]),
      .wr_data_o      (wr_data[WrClientGather]),
      .wr_strb_o      (wr_strb[WrClientGather]),
      .wr_data_last_o (wr_data_last[WrClientGather]),
      .wr_rsp_valid_i (wr_rsp_valid[WrClientGather]),
      .wr_rsp_i       (wr_rsp),
      .rpt_valid_o    (gather_rpt_valid),
      .rpt_o          (gather_rpt),
      .kill_valid_i   (kill_valid),
      .kill_slot_i    (kill_slot),
      .quiet_valid_o  (quiet_valid[QuietGather]),
      .quiet_slot_o   (quiet_slot[QuietGather])
  );

  // rh_fetch and rh_write never have one tag open under two slots, so they change slot freely
  rh_axi_rd_mux #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t),
      .SlotHold (~(4'b0001 << RdClientFetch))
  ) u_rd_mux (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .req_valid_i   (rd_req_valid),
      .req_ready_o   (rd_req_ready),
      .req_i         (rd_req),
      .rsp_valid_o   (rd_rsp_valid),
      .rsp_o         (rd_rsp),
      .rsp_data_o    (rd_data),
      .windows_i     (windows),
      .fault_valid_o (fault_valid[0]),
      .fault_slot_o  (fault_slot[0]),
      .fault_unit_o  (fault_unit[0]),
      .axi_req_o     (rd_axi_req),
      .axi_rsp_i     (axi_rsp_i),
      .idle_o        (rd_idle),
      .slot_pending_o(rd_pending)
  );

  rh_axi_wr_mux #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t),
      .SlotHold (~(4'b0001 << WrClientWrite))
  ) u_wr_mux (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .req_valid_i  (wr_req_valid),
      .req_ready_o  (wr_req_ready),
      .req_i        (wr_req),
      .data_valid_i (wr_data_valid),
      .data_ready_o (wr_data_ready),
      .data_i       (wr_data),
      .strb_i       (wr_strb),
      .last_i       (wr_data_last),
      .rsp_valid_o  (wr_rsp_valid),
      .rsp_o        (wr_rsp),
      .windows_i    (windows),
      .fault_valid_o(fault_valid[1]),
      .fault_slot_o (fault_slot[1]),
      .fault_unit_o (fault_unit[1]),
      .axi_req_o    (wr_axi_req),
      .axi_rsp_i    (axi_rsp_i),
      .idle_o       (wr_idle)
  );

  // one master port, read side from one mux and write side from the other
  always_comb begin
    axi_req_o          = rd_axi_req;
    axi_req_o.aw       = wr_axi_req.aw;
    axi_req_o.aw_valid = wr_axi_req.aw_valid;
    axi_req_o.w        = wr_axi_req.w;
    axi_req_o.w_valid  = wr_axi_req.w_valid;
    axi_req_o.b_ready  = wr_axi_req.b_ready;
  end

  assign perf_wr_idle = (|slots_busy) && !(axi_req_o.w_valid && axi_rsp_i.w_ready);

`ifndef SYNTHESIS
  a_no_transfer_in_reset :
  assert property (@(posedge clk_i) !rst_n |-> !axi_req_o.ar_valid && !axi_req_o.aw_valid
                   && !axi_req_o.w_valid && !axi_req_o.r_ready && !axi_req_o.b_ready);
  a_ready_out_of_reset :
  assert property (@(posedge clk_i) disable iff (!rst_n) $past(
      rst_n
  ) |-> axi_req_o.r_ready && axi_req_o.b_ready);
`endif

endmodule
