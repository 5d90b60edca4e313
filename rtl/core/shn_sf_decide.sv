// Filter protocol decision
module shn_sf_decide
  import shn_pkg::*;
  import shn_cfg_pkg::*;
(
    // lookup
    input  trk_t      trk_i,
    input  req_op_e   op_i,
    input  node_t     src_i,
    input  txn_t      txn_i,
    input  line_t     addr_i,
    input  logic      hit_i,
    input  sf_state_e state_i,
    input  agent_t    owner_i,
    input  shr_t      sharers_i,
    input  logic      has_free_i,
    // decision, before the speculative cancel and the pushes
    output logic      victim_o,
    output sf_dec_t   dec_o,
    // set update
    output logic      place_o,
    output logic      use_free_o,
    output sf_entry_t next_o
);

  `include "shn_assert.svh"

  logic      caching;
  agent_t    agent;
  sf_state_e found;
  logic      req_owner;
  logic      wb_class;
  sf_state_e view;
  shr_t      view_shr;
  logic      view_owner;
  logic      req_precise;
  logic      others_empty;
  shr_t      removed;
  logic      need_way;

  // Build an entry of the looked-up line
  function automatic sf_entry_t make_entry(input sf_state_e state, input agent_t owner,
                                           input shr_t sharers);
    sf_entry_t entry;
    entry = '0;
    if (state != SfI) begin
      entry.tag     = addr_i[LineW-1:SetW];
      entry.state   = state;
      entry.owner   = (state == SfE || state == SfO) ? owner : '0;
      entry.sharers = sharers;
    end
    return entry;
  endfunction

  // Compare the requester with the recorded holders
  assign caching   = is_caching(src_i);
  assign agent     = agent_t'(src_i);
  assign found     = hit_i ? state_i : SfI;
  assign req_owner = caching && (found == SfE || found == SfO) && owner_i == agent;
  assign wb_class  = op_i == ReqWriteBack || op_i == ReqEvict;
  assign view_shr  = hit_i ? sharers_i : '0;

  // A request from the recorded owner is decided without that owner, because
  // the owner can only have dropped a clean E line silently.
  always_comb begin
    view = found;
    if (req_owner && !wb_class) view = (found == SfO) ? SfS : SfI;
  end

  assign view_owner   = view == SfE || view == SfO;
  assign req_precise  = caching && (view == SfS || view == SfO) && shr_precise(view_shr, agent);
  assign removed      = caching ? shr_remove(view_shr, agent) : view_shr;
  assign others_empty = shr_empty(removed);

  always_comb begin
    dec_o               = '0;
    dec_o.trk           = trk_i;
    dec_o.state         = found;
    dec_o.grant         = CsI;
    dec_o.snp2_op       = SnpUniqueFwd;
    dec_o.job.htxn      = trk_htxn(trk_i);
    dec_o.job.addr      = addr_i;
    dec_o.job.own_op    = SnpInv;
    dec_o.job.owner     = owner_i;
    dec_o.job.has_owner = view_owner;
    dec_o.job.sharers   = view_shr;
    dec_o.job.requester = src_i;
    dec_o.job.req_txn   = txn_i;
    need_way            = 1'b0;
    next_o              = make_entry(view, owner_i, view_shr);

    unique case (op_i)
      // Serve a shared read
      ReqReadShared: begin
        dec_o.send_data = 1'b1;
        unique case (view)
          SfI: begin
            dec_o.mem_read = 1'b1;
            dec_o.grant    = CsE;
            need_way       = !hit_i;
            next_o         = make_entry(SfE, agent, '0);
          end
          SfS: begin
            dec_o.mem_read = 1'b1;
            dec_o.grant    = CsS;
            next_o         = make_entry(SfS, '0, shr_add(view_shr, agent));
          end
          default: begin
            dec_o.snp_wait      = 1'b1;
            dec_o.job.own_valid = 1'b1;
            dec_o.job.own_op    = SnpSharedFwd;
            dec_o.fwd           = 1'b1;
            dec_o.grant         = CsS;
            next_o              = make_entry(SfO, owner_i, shr_add(view_shr, agent));
          end
        endcase
      end

      // Serve a unique read or an upgrade
      ReqReadUnique, ReqCleanUnique: begin
        next_o = make_entry(SfE, agent, '0);
        if (op_i == ReqCleanUnique && req_precise) begin
          dec_o.snp_wait      = 1'b1;
          dec_o.job.own_valid = view_owner;
          dec_o.job.shr_valid = 1'b1;
          dec_o.grant         = CsM;
        end else begin
          dec_o.send_data = 1'b1;
          dec_o.grant     = CsE;
          unique case (view)
            SfI: begin
              dec_o.mem_read = 1'b1;
              need_way       = !hit_i;
            end
            SfS: begin
              dec_o.mem_read      = 1'b1;
              dec_o.snp_wait      = 1'b1;
              dec_o.job.shr_valid = 1'b1;
            end
            SfE: begin
              dec_o.snp_wait      = 1'b1;
              dec_o.job.own_valid = 1'b1;
              dec_o.job.own_op    = SnpUniqueFwd;
              dec_o.fwd           = 1'b1;
            end
            default: begin
              // Sharers other than the requester are invalidated first.
              dec_o.snp_wait = 1'b1;
              dec_o.fwd      = 1'b1;
              if (others_empty) begin
                dec_o.job.own_valid = 1'b1;
                dec_o.job.own_op    = SnpUniqueFwd;
              end else begin
                dec_o.job.shr_valid = 1'b1;
                dec_o.snp2          = 1'b1;
              end
            end
          endcase
        end
      end

      // Serve a one-time read
      ReqReadOnce: begin
        dec_o.send_data = 1'b1;
        if (view_owner) begin
          dec_o.snp_wait      = 1'b1;
          dec_o.job.own_valid = 1'b1;
          dec_o.job.own_op    = SnpOnceFwd;
          dec_o.fwd           = 1'b1;
        end else begin
          dec_o.mem_read = 1'b1;
        end
      end

      // Remove the owner or a sharer
      ReqWriteBack, ReqEvict: begin
        if (req_owner) begin
          dec_o.wb_post = op_i == ReqWriteBack;
          next_o = make_entry((found == SfO && !shr_empty(view_shr)) ? SfS : SfI, '0, view_shr);
        end else if (op_i == ReqEvict && req_precise) begin
          if (!others_empty) next_o = make_entry(found, owner_i, removed);
          else next_o = make_entry((found == SfO) ? SfE : SfI, owner_i, '0);
        end
      end

      // Invalidate every holder for writes and atomics
      ReqWriteFull, ReqWritePartial, ReqAtomic: begin
        next_o              = '0;
        dec_o.snp_wait      = view != SfI;
        dec_o.job.own_valid = view_owner;
        dec_o.job.own_op    = (op_i == ReqWriteFull) ? SnpInv : SnpCleanInv;
        dec_o.job.shr_valid = view == SfS || view == SfO;
        dec_o.wb_post       = 1'b1;
        if (op_i == ReqAtomic) begin
          dec_o.send_data = 1'b1;
          dec_o.mem_read  = !view_owner;
        end
      end

      default: ;
    endcase
  end

  // An allocating miss in a full set takes the way of an evicted entry
  assign victim_o   = need_way && !has_free_i;
  assign use_free_o = need_way;
  assign place_o    = hit_i || need_way;

  `SHN_ASSERT_COMB(forward_waits_a, !dec_o.fwd || dec_o.snp_wait)
  `SHN_ASSERT_COMB(forward_no_memory_a, !(dec_o.fwd && dec_o.mem_read))
  `SHN_ASSERT_COMB(wait_has_snoop_a, !dec_o.snp_wait || dec_o.job.own_valid || dec_o.job.shr_valid)
  `SHN_ASSERT_COMB(victim_places_a, !victim_o || (place_o && !hit_i))

endmodule
