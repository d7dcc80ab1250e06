// Queue operation in stage B

`include "bsp_assert.svh"

module bsp_queue_op
  import bsp_pkg::*;
  import bsp_queue_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    input qop_e op_i,

    // State of the queue
    input qstate_t           state_i,
    input ring_index_t       tail_i,
    input logic        [3:0] log2_i,
    input logic              enable_i,
    input logic              halted_i,
    input logic              nonempty_i,
    input logic              fetching_i,
    input logic              restart_i,
    input logic              bme_halt_i,

    // Register access
    input logic [ 1:0] reg_word_i,
    input logic        reg_write_i,
    input logic [63:0] reg_wdata_i,
    input logic [ 7:0] reg_wstrb_i,

    // Fetch, link and retirement operands
    input logic    [DescCountW-1:0] fetch_cap_i,
    input logic    [SlotCountW-1:0] fetch_share_i,
    input logic                     link_has_slot_i,
    input slot_t                    link_first_i,
    input slot_t                    link_last_i,
    input logic                     ret_pop_i,
    input logic                     ret_advance_i,
    input logic                     ret_halt_i,
    input status_e                  ret_code_i,
    input logic                     ret_linked_i,
    input slot_t                    ret_next_i,

    // Results
    output qstate_t                      state_o,
    output logic                         write_o,
    output logic        [          63:0] rdata_o,
    output logic        [          63:0] merged_o,
    output logic                         enable_rise_o,
    output logic        [DescCountW-1:0] fetch_count_o,
    output ring_index_t                  fetch_ahead_o,
    output logic                         size_fault_o,
    output logic                         halt_fault_o,
    output logic                         set_first_o,
    output slot_t                        set_first_slot_o,
    output logic                         set_linked_o,
    output slot_t                        set_linked_slot_o,
    output logic                         clear_nonempty_o,
    output logic                         restart_apply_o
);

  localparam int unsigned HeldW = SlotCountW + 1;

  ring_index_t mask;
  ring_index_t ahead;
  logic [HeldW-1:0] held;
  logic [DescCountW-1:0] align_count, ahead_count, share_count, first_min, second_min;

  // Merge a register write into the current word
  function automatic logic [63:0] merge_bytes(logic [63:0] old, logic [63:0] wdata,
                                              logic [7:0] wstrb);
    logic [63:0] result;
    for (int i = 0; i < 8; i++) begin
      result[8*i+:8] = wstrb[i] ? wdata[8*i+:8] : old[8*i+:8];
    end
    return result;
  endfunction

  assign mask = ring_mask(log2_i);

  // Size a fetch as the least of the aligned group, the new descriptors, the function's room and
  // the queue's share of the function's slots, comparing in pairs. A queue never holds more than
  // a function's slots plus one fetch group, so the held count is taken on the low bits only.
  always_comb begin
    held = HeldW'(state_i.fetch - state_i.head) & HeldW'(mask);
    ahead = (tail_i - state_i.fetch) & mask;
    align_count = DescCountW'(FetchMaxDesc - 32'(state_i.fetch[2:0]));
    ahead_count = (ahead < RingIndexW'(FetchMaxDesc)) ? DescCountW'(ahead)
                                                      : DescCountW'(FetchMaxDesc);
    if (held >= HeldW'(fetch_share_i)) share_count = '0;
    else if (HeldW'(fetch_share_i) - held < HeldW'(FetchMaxDesc)) begin
      share_count = DescCountW'(HeldW'(fetch_share_i) - held);
    end else share_count = DescCountW'(FetchMaxDesc);
    first_min  = (align_count < ahead_count) ? align_count : ahead_count;
    second_min = (fetch_cap_i < share_count) ? fetch_cap_i : share_count;
  end

  assign enable_rise_o = merged_o[QcEnableBit] && !enable_i;

  // Run the operation
  always_comb begin
    state_o = state_i;
    write_o = 1'b0;
    rdata_o = '0;
    merged_o = '0;
    fetch_ahead_o = '0;
    fetch_count_o = '0;
    size_fault_o = 1'b0;
    halt_fault_o = 1'b0;
    set_first_o = 1'b0;
    set_first_slot_o = '0;
    set_linked_o = 1'b0;
    set_linked_slot_o = '0;
    clear_nonempty_o = 1'b0;
    restart_apply_o = 1'b0;

    if (valid_i) begin
      unique case (op_i)
        QOP_REG: begin
          unique case (reg_word_i)
            2'd0: rdata_o = {state_i.desc_base, 8'b0};
            2'd1: rdata_o = {state_i.cpl_base, 8'b0};
            2'd2:
            rdata_o = {
              16'b0,
              bme_halt_i ? ST_GATE_DROP : state_i.code,
              6'b0,
              nonempty_i || fetching_i,
              halted_i,
              20'b0,
              state_i.vector,
              log2_i,
              3'b0,
              enable_i
            };
            default: rdata_o = {16'b0, tail_i, 16'b0, state_i.head};
          endcase
          merged_o = merge_bytes(rdata_o, reg_wdata_i, reg_wstrb_i);
          if (reg_write_i) begin
            write_o = 1'b1;
            unique case (reg_word_i)
              2'd0: state_o.desc_base = merged_o[63:8];
              2'd1: state_o.cpl_base = merged_o[63:8];
              2'd2: begin
                state_o.vector = merged_o[QcVectorLsb+:MsixVecW];
                restart_apply_o = reg_wstrb_i[2] && reg_wdata_i[QcRestartBit] && halted_i &&
                    !nonempty_i && !fetching_i && !enable_rise_o;
                if (enable_rise_o) begin
                  state_o.head  = '0;
                  state_o.fetch = '0;
                  state_o.phase = 1'b1;
                  state_o.code  = ST_OK;
                  if (!size_legal(merged_o[QcLog2SizeLsb+:4])) begin
                    size_fault_o = 1'b1;
                    state_o.code = ST_DESC_ERR;
                  end
                end
              end
              default: write_o = 1'b0;
            endcase
          end
        end

        QOP_FETCH: begin
          fetch_ahead_o = ahead;
          fetch_count_o = (first_min < second_min) ? first_min : second_min;
          state_o.fetch = (state_i.fetch + RingIndexW'(fetch_count_o)) & mask;
          write_o = fetch_count_o != '0;
        end

        QOP_LINK: begin
          restart_apply_o = restart_i && !link_has_slot_i && !nonempty_i;
          if (link_has_slot_i) begin
            write_o = 1'b1;
            state_o.last_slot = link_last_i;
            if (nonempty_i) begin
              set_linked_o = 1'b1;
              set_linked_slot_o = state_i.last_slot;
            end else begin
              set_first_o = 1'b1;
              set_first_slot_o = link_first_i;
            end
          end
        end

        QOP_RET: begin
          // A record answers with the state, and the head moves only once its header is taken
          if (ret_pop_i) begin
            if (ret_advance_i) begin
              write_o = 1'b1;
              state_o.head = (state_i.head + 1'b1) & mask;
              if (state_o.head == '0) state_o.phase = !state_i.phase;
            end
            if (ret_halt_i && !halted_i) begin
              write_o = 1'b1;
              halt_fault_o = 1'b1;
              state_o.code = ret_code_i;
            end
            if (ret_linked_i) begin
              set_first_o = 1'b1;
              set_first_slot_o = ret_next_i;
            end else begin
              clear_nonempty_o = 1'b1;
              restart_apply_o  = restart_i && !fetching_i;
            end
          end
        end
      endcase

      // Restart from the head once the queue is idle
      if (restart_apply_o) begin
        write_o = 1'b1;
        state_o.fetch = state_o.head;
        state_o.code = ST_OK;
      end
    end
  end

`ifndef SYNTHESIS
  `BSP_ASSERT(
      QueueOpHeldBound,
      valid_i && op_i == QOP_FETCH |-> (RingIndexW'(state_i.fetch - state_i.head) & mask) < RingIndexW'(2 ** HeldW))
  `BSP_ASSERT(QueueOpOneListUpdate, !(set_first_o && set_linked_o))
  `BSP_ASSERT(QueueOpHaltedHasError, valid_i && halted_i && !bme_halt_i |-> state_i.code != ST_OK)
  `BSP_ASSERT(QueueOpHaltFaultHasError, halt_fault_o |-> ret_code_i != ST_OK)
  `BSP_ASSERT(QueueOpFetchInRing,
              valid_i && op_i == QOP_FETCH |-> RingIndexW'(fetch_count_o) <= fetch_ahead_o)
  `BSP_ASSERT(QueueOpFetchCap, valid_i && op_i == QOP_FETCH |-> fetch_count_o <= fetch_cap_i)
  `BSP_ASSERT(
      QueueOpFetchShare,
      valid_i && op_i == QOP_FETCH && fetch_count_o != '0 |-> held + HeldW'(fetch_count_o) <= HeldW'(fetch_share_i))
`endif

endmodule
