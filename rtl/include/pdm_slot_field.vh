// =============================================================================
// pdm_slot_field.vh : field and value of one FSP slot write
// =============================================================================

// Field 0 selects the slot, then LATENCY to VREF_CA in the order of
// initialization. Needs pdm_defs.vh and pdm_regs.vh included before it.
// VREF_DQ is the field whose code can differ between the channels.
localparam [2:0] PDM_SLOT_FIELD_VREF_DQ = 3'd5;

function automatic [PDM_MRF_W+PDM_MRV_W-1:0] pdm_slot_field(
    input [2:0] field, input slot, input [30:0] mr_word, input [PDM_VREF_W-1:0] vref);
  case (field)
    3'd0:    pdm_slot_field = {PDM_MRF_FSP_WR, 7'd0, slot};
    3'd1:    pdm_slot_field = {PDM_MRF_LATENCY, mr_word[PDM_MR_LATENCY+:8]};
    3'd2:    pdm_slot_field = {PDM_MRF_NWR, mr_word[PDM_MR_NWR+:8]};
    3'd3:    pdm_slot_field = {PDM_MRF_ODT_DQ, 4'd0, mr_word[PDM_MR_ODT_DQ+:4]};
    3'd4:    pdm_slot_field = {PDM_MRF_ODT_CA, 4'd0, mr_word[PDM_MR_ODT_CA+:4]};
    PDM_SLOT_FIELD_VREF_DQ: pdm_slot_field = {PDM_MRF_VREF_DQ, 1'b0, mr_word[PDM_MR_VREF_DQ+:PDM_VREF_W]};
    default: pdm_slot_field = {PDM_MRF_VREF_CA, 1'b0, vref};
  endcase
endfunction
