// ============================================================================
// bol_tb_sb.sv : cell scoreboard of the top-level testbench
// ============================================================================
`timescale 1ps / 1ps

package bol_tb_sb_pkg;

  import bol_tb_pkg::*;

`include "bol_defs.vh"

  typedef cplx_t cplx_da[];

  // Cell marks above the 40 tag bits, read as zero while the port is 40 bits
  // wide: CSI invalid, MISO cell of a split pair
  localparam int        MARK_CSI     = 40;
  localparam int        MARK_SPLIT   = 41;
  localparam int        DVBT_SYMBOLS = 68;
  // Full scale of the CSI field in unsigned Q12.4, and the largest finite
  // binary16 value, which reads as 33.0 dB in Q12.4 and never as full scale
  localparam bit [15:0] CSI_FULL     = 16'hFFFF;
  localparam bit [15:0] CSI_FULL_F16 = 16'h7BFF;

  // ==========================================================================
  // Per-channel, per-port scoreboard
  // ==========================================================================
  // Cells of one symbol are gathered, the symbol is matched to the transmitted
  // one by its tags and, for the first symbol only, by content, and then every
  // cell is compared. The frame offset found on the first symbol must hold for
  // the rest of the run.
  class bol_tb_sb;
    string     name;
    int        channel;
    bol_tb_tx  tx;
    int        errors;
    int        max_report;
    int        frame_offset;
    bit        have_offset;
    // symbol being received
    int        cur_frm;
    int        cur_sym;
    int        cur_stype;
    bit        cur_disc;
    bit        cur_miso;
    int        miso_mixed;
    cplx_t     cur_cells[$];
    real       cur_csi[$];
    int        cur_flags[$];
    bit        cur_last[$];
    int        cur_cidx[$];
    // next symbol expected in time order
    bit        have_next;
    int        next_tx_frame;
    int        next_sym;
    // figures
    real       sum_sig[8];
    real       sum_err[8];
    longint    cells[8];
    int        symbols[8];
    int        symbols_checked;
    int        frames_seen[$];
    int        fd_dump;
    int        first_tx_frame;
    real       min_symbol_mer;
    bol_tb_sb  partner;
    // symbols sent while the channel cut the signal, checked for tags only
    int        faded_symbols;
    // symbols left without TLAST and dropped at the next discontinuity flag
    int        cut_symbols;
    // symbols whose every cell is marked CSI-invalid with a CSI of zero
    int        erased_symbols;
    // loss of lock: no symbol of frame loss_frame or earlier after loss_cycle
    longint    loss_cycle;
    int        loss_frame;
    int        first_frame_after_loss;
    int        resyncs;
    int        unmatched;
    int        match_count;
    int        partner_match_count;
    bit        rematch_pending;
    int        offset_before;
    // DVB-T acquisition: 1 drops every symbol, 2 drops symbols up to the
    // first symbol 0 after lock
    int        wait_frame;
    // dump the symbols dropped while waiting, with their own tags
    bit        dump_wait;
    // tags of the last beat, taken or dropped
    int        last_frm;
    int        last_sym;
    // full-scale CSI, with and without the CSI-invalid mark
    longint    csi_full_unmarked;
    longint    csi_full_marked;
    int        csi_full_symbols;
    string     csi_full_first;
    bit        cur_full;
    // DVB-T realignment by a disagreeing C_TALIGN write. State 1 runs from
    // the write through the symbols of the cut frame, 2 is inside the partial
    // frame (L1 port only), 0 again from the first symbol of the next
    // complete frame. old_shift is the number of positions by which the old
    // numbering runs ahead of the sent positions.
    int        partial_state;
    int        old_shift;
    int        old_symbols;
    int        old_first_frm;
    int        old_first_sym;
    int        old_last_frm;
    int        old_last_sym;
    int        part_frm;
    int        part_first;
    int        part_last;
    int        partial_symbols;
    longint    partial_cells;
    int        flag_frm;
    int        flag_sym;
    bit        flag_seen;
    longint    flag_cycle;
    int        flagged_symbols;
    // no symbol may carry the discontinuity flag after an agreeing write
    bit        no_disc;
    int        no_disc_from_frm;
    int        no_disc_from_sym;
    // tags of the last symbol closed, and of the one before it
    int        closed_frm;
    int        closed_sym;
    int        before_frm;
    int        before_sym;
    int        cur_disc_cells;
    // the frame offset may change once at a realignment
    bit        offset_may_change;
    // Acquisition P2 symbols that leave before EV_L1_READY carry the P1
    // fraction error and are not usable (bol_ctl specification, section 2),
    // so their content is counted, not failed. in_acq is set with each beat.
    bit        in_acq;
    bit        cur_acq;
    int        acq_unusable;
    // cells tagged as a window probe, which no port may carry
    longint    probe_cells;
    int        probe_symbols;

    // tag fields of the first beat of each symbol
    covergroup cg_tags with function sample(bit [2:0] stype, bit disc, bit miso, bit acq);
      option.per_instance = 1;
      coverpoint stype {
        bins p2    = {STYPE_P2};
        bins data  = {STYPE_DATA};
        bins fc    = {STYPE_FC};
        bins tdata = {STYPE_TDATA};
      }
      coverpoint disc;
      coverpoint miso;
      coverpoint acq;
      type_disc: cross stype, disc;
    endgroup

    function new(string name_in, int channel_in, bol_tb_tx tx_in);
      cg_tags = new();
      name = name_in;
      channel = channel_in;
      tx = tx_in;
      max_report = 20;
      min_symbol_mer = 3.0;
      first_tx_frame = -1;
      loss_cycle = -1;
      first_frame_after_loss = -1;
    endfunction

    // core cycle of the 400 MHz clock that started at time zero
    function longint now();
      return longint'($time / 2500);
    endfunction

    function void fail(string msg);
      errors++;
      if (errors <= max_report) $error("%s ch%0d: %s", name, channel, msg);
    endfunction

    function void beat(bit [47:0] data, bit [47:0] user, bit last);
      cplx_t c;
      int    cidx;
      int    sym;
      int    stype;
      int    frm;
      cidx  = user[OU_CIDX_LSB+:CIDX_W];
      sym   = user[OU_SYM_LSB+:SYM_W];
      stype = user[OU_STYPE_LSB+:STYPE_W];
      frm   = user[OU_FRM_LSB+:FRM_W];
      last_frm = frm;
      last_sym = sym;
      c.re  = real'($signed(data[OUT_I_LSB+:16])) / 4096.0;
      c.im  = real'($signed(data[OUT_Q_LSB+:16])) / 4096.0;
      // A symbol cut by a restart ends without TLAST, and the next symbol on
      // the port carries the discontinuity flag, which drops it here.
      if (cur_cells.size() != 0 && (frm != cur_frm || sym != cur_sym || stype != cur_stype)) begin
        if (user[OU_DISC_LSB]) begin
          cut_symbols++;
          $display("%s ch%0d: symbol f%0d s%0d cut after %0d cells, dropped at the discontinuity",
                   name, channel, cur_frm, cur_sym, cur_cells.size());
          clear();
        end else begin
          fail($sformatf("symbol f%0d s%0d ended without TLAST after %0d cells", cur_frm,
                         cur_sym, cur_cells.size()));
          close_symbol();
        end
      end
      if (cur_cells.size() == 0) begin
        cur_frm   = frm;
        cur_sym   = sym;
        cur_stype = stype;
        cur_disc  = user[OU_DISC_LSB];
        cur_miso  = user[OU_MISO_LSB];
        cur_acq   = in_acq;
        cg_tags.sample(stype[2:0], user[OU_DISC_LSB], user[OU_MISO_LSB], in_acq);
        if (stype == STYPE_PROBE) begin
          probe_symbols++;
          fail($sformatf("window probe f%0d s%0d left the port at cycle %0d", frm, sym, now()));
        end
      end
      if (stype == STYPE_PROBE) probe_cells++;
      if (user[OU_MISO_LSB] != cur_miso) miso_mixed++;
      if (user[OU_DISC_LSB]) cur_disc_cells++;
      cur_cells.push_back(c);
      cur_csi.push_back(csi_value(data[OUT_CSI_LSB+:16]));
      cur_flags.push_back(int'(user[OUT_USER_W-1:OU_INVALID_LSB]));

      // A cell at full-scale CSI must carry the CSI-invalid mark
      if (data[OUT_CSI_LSB+:16] == CSI_FULL || data[OUT_CSI_LSB+:16] == CSI_FULL_F16) begin
        if (user[MARK_CSI]) csi_full_marked++;
        else begin
          csi_full_unmarked++;
          if (!cur_full) begin
            csi_full_symbols++;
            if (csi_full_first == "")
              csi_full_first = $sformatf("tag f%0d s%0d type %0d discont %0d cell %0d at cycle %0d",
                                         frm, sym, stype, user[OU_DISC_LSB], cidx, now());
          end
          cur_full = 1;
        end
      end
      cur_last.push_back(last);
      cur_cidx.push_back(cidx);
      if (last) close_symbol();
    endfunction

    function bit erased();
      foreach (cur_flags[i]) if (!cur_flags[i][0] || cur_csi[i] != 0.0) return 0;
      return cur_flags.size() != 0;
    endfunction

    // position of a frame tag in the transmitter's history
    function int tx_frame_of(int frm);
      int best;
      best = -1;
      foreach (tx.history[i])
        if ((((tx.history[i].frame - frame_offset) % 256) + 256) % 256 == frm) best = tx.history[i].frame;
      return best;
    endfunction

    // TPS cells of DVB-T symbols on the L1 port, data cells otherwise
    function cplx_da ref_cells(bol_tb_sym rec);
      if (name == "l1" && rec.stype == STYPE_TDATA) return rec.tps;
      return rec.cells;
    endfunction

    function real symbol_error(bol_tb_sym rec);
      real   e;
      int    n;
      cplx_t sent[];
      sent = ref_cells(rec);
      e = 0.0;
      n = (sent.size() < cur_cells.size()) ? sent.size() : cur_cells.size();
      for (int i = 0; i < n; i++)
        e += (cur_cells[i].re - sent[i].re) ** 2 + (cur_cells[i].im - sent[i].im) ** 2;
      return (n == 0) ? 1.0e9 : e / n;
    endfunction

    // largest median cell error of a symbol that follows the sent one
    function real content_floor(bol_tb_sym rec);
      real   p;
      cplx_t sent[];
      sent = ref_cells(rec);
      p = 0.0;
      foreach (sent[i]) p += sent[i].re ** 2 + sent[i].im ** 2;
      if (sent.size() == 0) return 1.0e9;
      return p / sent.size() * $pow(10.0, -min_symbol_mer / 10.0);
    endfunction

    function real median_error(bol_tb_sym rec);
      real   errors[$];
      int    n;
      cplx_t sent[];
      sent = ref_cells(rec);
      n = (sent.size() < cur_cells.size()) ? sent.size() : cur_cells.size();
      for (int i = 0; i < n; i++)
        errors.push_back((cur_cells[i].re - sent[i].re) ** 2 +
                         (cur_cells[i].im - sent[i].im) ** 2);
      if (n == 0) return 1.0e9;
      errors.sort();
      return errors[n / 2];
    endfunction

    function void close_symbol();
      bol_tb_sym rec;
      bol_tb_sym best;
      real       e;
      real       best_e;
      int        f;
      int        n;
      real       second_e;
      cplx_t     sent[];
      if (cur_cells.size() == 0) return;
      before_frm = closed_frm;
      before_sym = closed_sym;
      closed_frm = cur_frm;
      closed_sym = cur_sym;
      flagged_symbols += cur_disc;
      if (wait_frame == 2 && cur_sym == 0) wait_frame = 0;
      if (wait_frame != 0) begin
        if (dump_wait && fd_dump != 0) begin
          $fwrite(fd_dump, "Q %0d %0d %0d %0d %0d %0d\n", channel, cur_frm, cur_sym, cur_stype,
                  cur_disc, cur_cells.size());
          foreach (cur_cells[i])
            $fwrite(fd_dump, "%.6f %.6f %.6e %0d\n", cur_cells[i].re, cur_cells[i].im,
                    cur_csi[i], cur_flags[i]);
        end
        clear();
        return;
      end

      if (no_disc && cur_disc)
        fail($sformatf("symbol f%0d s%0d carries the discontinuity flag after a C_TALIGN write that agrees with the alignment (written at tag f%0d s%0d)",
                       cur_frm, cur_sym, no_disc_from_frm, no_disc_from_sym));

      // DVB-T realignment (interface specification, section 3.2.1)
      if (partial_state == 1 && !cur_disc && continues(before_frm, before_sym)) begin
        old_symbol();
        return;
      end
      if (partial_state == 1 && name == "l1") begin
        if (!cur_disc)
          fail($sformatf("first symbol f%0d s%0d after the cut of frame %0d carries no discontinuity flag",
                         cur_frm, cur_sym, old_last_frm));
        if (cur_sym == 0) begin
          position0_symbol();
        end else begin
          part_frm = cur_frm;
          part_first = cur_sym;
          partial_state = 2;
          $display("%s ch%0d: partial frame at tag f%0d s%0d after %0d symbols of the cut frame",
                   name, channel, cur_frm, cur_sym, old_symbols);
          if (cur_frm != (old_last_frm + 1) % 256)
            fail($sformatf("partial frame tagged frame %0d, cut frame %0d", cur_frm,
                           old_last_frm));
          partial_symbol();
          return;
        end
      end else if (partial_state == 1) begin
        if (cur_disc || cur_sym == 0) begin
          if (cur_sym != 0)
            fail($sformatf("first cell-port symbol f%0d s%0d after the cut of frame %0d is not symbol 0",
                           cur_frm, cur_sym, old_last_frm));
          if (!cur_disc)
            fail($sformatf("first cell-port symbol f%0d s%0d after the cut of frame %0d carries no discontinuity flag",
                           cur_frm, cur_sym, old_last_frm));
          position0_symbol();
        end else begin
          partial_cells += cur_cells.size();
          fail($sformatf("symbol f%0d s%0d with %0d cells left the cell port after the cut of frame %0d; it neither continues that frame nor starts the next complete one",
                         cur_frm, cur_sym, cur_cells.size(), old_last_frm));
          clear();
          return;
        end
      end else if (partial_state == 2) begin
        if (cur_frm == part_frm && cur_sym == before_sym + 1 && !cur_disc) begin
          partial_symbol();
          return;
        end
        if (before_sym != DVBT_SYMBOLS - 1)
          fail($sformatf("partial frame %0d ends at symbol %0d, not at the end of the frame",
                         part_frm, before_sym));
        if (cur_sym != 0 || cur_frm != (part_frm + 1) % 256)
          fail($sformatf("symbol f%0d s%0d follows partial frame %0d, symbol 0 of frame %0d expected",
                         cur_frm, cur_sym, part_frm, (part_frm + 1) % 256));
        partial_state = 0;
        offset_may_change = 1;
        rematch();
      end

      // The frame counter keeps running through a restart, but frames that
      // pass without a frame start are not counted, so the frame offset is
      // found again at the first symbol flagged as following lost data. That
      // symbol may also follow a gap in the symbol order.
      if (cur_disc && have_offset) begin
        $display("%s ch%0d: discontinuity at tag f%0d s%0d, frame matched again", name, channel,
                 cur_frm, cur_sym);
        rematch_pending = 1;
        offset_before = frame_offset;
        have_offset = 0;
        have_next = 0;
        resyncs++;
      end

      // Both ports carry one frame counter, so an offset found on the L1 port
      // is taken when the cell port has none, or when the L1 port has found
      // a new one since.
      if (partner != null && partner.have_offset &&
          (!have_offset || partner.match_count != partner_match_count)) begin
        if (have_offset && partner.frame_offset != frame_offset && loss_cycle < 0 &&
            !offset_may_change)
          fail($sformatf("frame offset %0d became %0d on the %s port without a loss of lock",
                         frame_offset, partner.frame_offset, partner.name));
        if (have_offset) have_next = 0;
        frame_offset = partner.frame_offset;
        partner_match_count = partner.match_count;
        have_offset = 1;
        $display("%s ch%0d: frame offset %0d taken from the %s port", name, channel, frame_offset,
                 partner.name);
      end

      // Match the frame by content. The symbol must follow the best sent
      // one, and that one must be clearly better than any other, because
      // most cells of P2 symbol 0 carry the same L1 in every frame. Until a
      // symbol matches, symbols are reported or left unchecked.
      if (!have_offset) begin
        best = null;
        best_e = 1.0e30;
        second_e = 1.0e30;
        foreach (tx.history[i]) begin
          rec = tx.history[i];
          if (rec.symbol == cur_sym && rec.stype == cur_stype &&
              ref_cells(rec).size() == cur_cells.size()) begin
            e = symbol_error(rec);
            if (e < best_e) begin
              second_e = best_e;
              best_e = e;
              best = rec;
            end else if (e < second_e) begin
              second_e = e;
            end
          end
        end
        if ((best == null || median_error(best) > content_floor(best)) && cur_acq &&
            name == "l1") begin
          acq_unusable++;
          clear();
          return;
        end
        if (best == null || median_error(best) > content_floor(best)) begin
          fail($sformatf("symbol f%0d s%0d type %0d with %0d cells follows no sent symbol",
                         cur_frm, cur_sym, cur_stype, cur_cells.size()));
          clear();
          return;
        end
        if (second_e < 2.0 * best_e) begin
          unmatched++;
          $display("%s ch%0d: symbol f%0d s%0d is not clearly one sent symbol, left unchecked",
                   name, channel, cur_frm, cur_sym);
          clear();
          return;
        end
        frame_offset = best.frame - cur_frm;
        have_offset = 1;
        match_count++;
        if (partner != null) partner_match_count = partner.match_count;
        $display("%s ch%0d: frame tag %0d is sent frame %0d", name, channel, cur_frm, best.frame);

        // Without a loss of lock the frame counter keeps its offset to the
        // sent frames across a discontinuity (a FEF or a dropped job).
        if (rematch_pending) begin
          have_next = 0;
          rematch_pending = 0;
          if (frame_offset != offset_before && loss_cycle < 0 && !offset_may_change)
            fail($sformatf("frame offset %0d became %0d at a discontinuity without a loss of lock",
                           offset_before, frame_offset));
        end
      end
      f = tx_frame_of(cur_frm);
      if (first_tx_frame < 0) first_tx_frame = f;
      rec = (f < 0) ? null : tx.find(f, cur_sym);
      if (rec == null) begin
        fail($sformatf("symbol f%0d s%0d matches no sent symbol", cur_frm, cur_sym));
        clear();
        return;
      end

      // nothing of the lost frames once the loss is declared
      if (loss_cycle >= 0 && now() > loss_cycle) begin
        if (f <= loss_frame)
          fail($sformatf("symbol f%0d s%0d of a lost frame left %0d cycles after the loss", f,
                         cur_sym, now() - loss_cycle));
        else if (first_frame_after_loss < 0) first_frame_after_loss = f;
      end

      // order and uniqueness
      if (have_next && (f != next_tx_frame || cur_sym != next_sym))
        fail($sformatf("symbol sent f%0d s%0d arrived, sent f%0d s%0d expected", f, cur_sym,
                       next_tx_frame, next_sym));
      // a DVB-T symbol leaves once on each port, its TPS cells on the L1 port
      if (name == "l1" && rec.stype == STYPE_TDATA) begin
        if (rec.tps_taken != 0) fail($sformatf("sent symbol f%0d s%0d left twice", f, cur_sym));
        rec.tps_taken++;
      end else begin
        if (rec.taken != 0) fail($sformatf("sent symbol f%0d s%0d left twice", f, cur_sym));
        rec.taken++;
      end
      if (rec.stype != cur_stype)
        fail($sformatf("symbol f%0d s%0d tagged type %0d, sent type %0d", f, cur_sym,
                       cur_stype, rec.stype));
      if (rec.miso != cur_miso || miso_mixed != 0)
        fail($sformatf("symbol f%0d s%0d tagged MISO %0d (%0d cells differ), sent %s", f,
                       cur_sym, cur_miso, miso_mixed, rec.miso ? "MISO" : "SISO"));
      sent = ref_cells(rec);
      if (cur_cells.size() != sent.size())
        fail($sformatf("symbol f%0d s%0d has %0d cells, %0d data cells were sent", f, cur_sym,
                       cur_cells.size(), sent.size()));
      foreach (cur_cidx[i]) begin
        if (cur_cidx[i] != i) begin
          fail($sformatf("symbol f%0d s%0d cell %0d tagged index %0d", f, cur_sym, i,
                         cur_cidx[i]));
          break;
        end
      end
      foreach (cur_last[i])
        if (cur_last[i] != (i == cur_cells.size() - 1))
          fail($sformatf("symbol f%0d s%0d TLAST on cell %0d", f, cur_sym, i));

      // Content identity: a symbol whose cells are uncorrelated with the sent
      // ones has an MER near -3 dB, so anything below the floor is reported.
      // The median cell error is used, because on a 0 dB echo a few cells at
      // the notches carry most of the error of a correct symbol.
      e = symbol_error(rec);
      if (tx.fade_first >= 0 && rec.start + rec.len > tx.fade_first && rec.start < tx.fade_last)
      begin
        faded_symbols++;
        if (fd_dump != 0)
          $fwrite(fd_dump, "X %0d %0d %0d\n", channel, f, cur_sym);
        next_after(rec, f);
        clear();
        return;
      end
      // A symbol whose every cell carries the CSI-invalid mark with a CSI of
      // zero is erased (a column of its channel estimate had no observation),
      // so its values are not compared.
      if (erased()) begin
        erased_symbols++;
        $display("%s ch%0d: symbol f%0d s%0d erased, values not compared", name, channel, f,
                 cur_sym);
        next_after(rec, f);
        clear();
        return;
      end
      if (sent.size() != 0) begin
        real sym_mer;
        real p;
        p = 0.0;
        foreach (sent[i]) p += sent[i].re ** 2 + sent[i].im ** 2;
        p = p / sent.size();
        e = median_error(rec);
        sym_mer = (e > 0.0) ? 10.0 * $log10(p / e) : 99.0;
        if (e > content_floor(rec) && cur_acq && name == "l1") acq_unusable++;
        else if (e > content_floor(rec))
          fail($sformatf("symbol f%0d s%0d cells do not follow the sent ones (median MER %0.1f dB)",
                         f, cur_sym, sym_mer));
      end

      // error figures
      n = (sent.size() < cur_cells.size()) ? sent.size() : cur_cells.size();
      for (int i = 0; i < n; i++) begin
        sum_sig[cur_stype] += sent[i].re ** 2 + sent[i].im ** 2;
        sum_err[cur_stype] += (cur_cells[i].re - sent[i].re) ** 2 +
                              (cur_cells[i].im - sent[i].im) ** 2;
      end
      cells[cur_stype] += n;
      symbols[cur_stype]++;
      symbols_checked++;
      if (fd_dump != 0) begin
        $fwrite(fd_dump, "S %0d %0d %0d %0d %0d %0d\n", channel, f, cur_sym, cur_stype,
                cur_disc, cur_cells.size());
        foreach (cur_cells[i])
          $fwrite(fd_dump, "%.6f %.6f %.6e %0d\n", cur_cells[i].re, cur_cells[i].im, cur_csi[i],
                  cur_flags[i]);
      end
      if (frames_seen.size() == 0 || frames_seen[$] != f) frames_seen.push_back(f);

      next_after(rec, f);
      clear();
    endfunction

    // symbol that follows the one with the given tags in frame order
    function bit continues(int frm, int sym);
      if (sym == DVBT_SYMBOLS - 1) return cur_sym == 0 && cur_frm == (frm + 1) % 256;
      return cur_frm == frm && cur_sym == sym + 1;
    endfunction

    // Sent symbol at a frame position whose cells the received ones follow
    // best, null when none lies within the content floor
    function bol_tb_sym sent_at(int position);
      bol_tb_sym best;
      real       best_e;
      real       e;
      best = null;
      best_e = 1.0e30;
      foreach (tx.history[i]) begin
        if (tx.history[i].symbol != position || tx.history[i].stype != STYPE_TDATA ||
            ref_cells(tx.history[i]).size() != cur_cells.size())
          continue;
        e = symbol_error(tx.history[i]);
        if (e < best_e) begin
          best_e = e;
          best = tx.history[i];
        end
      end
      if (best != null && median_error(best) > content_floor(best)) return null;
      return best;
    endfunction

    // tags, order, TLAST and cell count of a symbol checked at its position
    function void check_shape(int position, string what);
      bol_tb_sym rec;
      foreach (cur_cidx[i])
        if (cur_cidx[i] != i) begin
          fail($sformatf("%s f%0d s%0d cell %0d tagged index %0d", what, cur_frm, cur_sym, i,
                         cur_cidx[i]));
          break;
        end
      foreach (cur_last[i])
        if (cur_last[i] != (i == cur_cells.size() - 1))
          fail($sformatf("%s f%0d s%0d TLAST on cell %0d", what, cur_frm, cur_sym, i));
      // an erased symbol is checked for its cell count only
      if (erased()) begin
        erased_symbols++;
        rec = null;
        foreach (tx.history[i])
          if (tx.history[i].symbol == position && tx.history[i].stype == STYPE_TDATA)
            rec = tx.history[i];
        $display("%s ch%0d: %s f%0d s%0d erased, values not compared", name, channel, what,
                 cur_frm, cur_sym);
        if (rec == null || ref_cells(rec).size() != cur_cells.size())
          fail($sformatf("%s f%0d s%0d has %0d cells, position %0d holds %0d", what, cur_frm,
                         cur_sym, cur_cells.size(), position,
                         (rec == null) ? -1 : ref_cells(rec).size()));
        return;
      end
      rec = sent_at(position);
      if (rec == null) begin
        int invalid;
        invalid = 0;
        foreach (cur_flags[i]) invalid += cur_flags[i][0];
        fail($sformatf("%s f%0d s%0d with %0d cells (%0d marked CSI invalid) follows no sent symbol at position %0d",
                       what, cur_frm, cur_sym, cur_cells.size(), invalid, position));
      end
    endfunction

    // A symbol of the cut frame requested before the write leaves as usual,
    // numbered by the old alignment. Its content is compared only when the
    // old numbering kept the scattered-pilot phase.
    function void old_symbol();
      if (old_symbols == 0) begin
        old_first_frm = cur_frm;
        old_first_sym = cur_sym;
      end
      old_symbols++;
      old_last_frm = cur_frm;
      old_last_sym = cur_sym;
      if (old_shift % 4 == 0)
        check_shape(((cur_sym - old_shift) % DVBT_SYMBOLS + DVBT_SYMBOLS) % DVBT_SYMBOLS,
                    "symbol of the cut frame");
      clear();
    endfunction

    // TPS symbol of the partial frame on the L1 port, at its own position
    function void partial_symbol();
      partial_symbols++;
      partial_cells += cur_cells.size();
      part_last = cur_sym;
      check_shape(cur_sym, "symbol of the partial frame");
      clear();
    endfunction

    // First symbol of the next complete frame: every cell on this port
    // flagged, then matched again, because the frame offset moves
    function void position0_symbol();
      flag_seen = 1;
      flag_frm = cur_frm;
      flag_sym = cur_sym;
      flag_cycle = now();
      if (cur_disc_cells != cur_cells.size())
        fail($sformatf("symbol f%0d s%0d after the cut carries the discontinuity flag on %0d of %0d cells",
                       cur_frm, cur_sym, cur_disc_cells, cur_cells.size()));
      $display("%s ch%0d: complete frame at tag f%0d s%0d after %0d symbols of the cut frame and %0d of the partial frame",
               name, channel, cur_frm, cur_sym, old_symbols, partial_symbols);
      partial_state = 0;
      offset_may_change = 1;
      rematch();
    endfunction

    // next expected symbol
    function void next_after(bol_tb_sym rec, int f);
      bol_tb_sym following;
      have_next = 1;
      next_tx_frame = f;
      next_sym = cur_sym + 1;
      if (next_sym >= rec.nsym || name == "l1" && rec.stype != STYPE_TDATA && next_sym >= rec.np2)
      begin
        next_tx_frame = f + 1;
        following = tx.find(f + 1, 0);
        next_sym = (name == "l1" || following == null) ? 0 : following.np2;
        if (following == null) have_next = 0;
      end
    endfunction

    // At a DVB-T lock the next symbol follows the lost frames of an earlier
    // loss, and the discontinuity flag of the restart left with the
    // acquisition, so the frame offset and the order are found again.
    function void rematch();
      have_next = 0;
      if (have_offset) begin
        rematch_pending = 1;
        offset_before = frame_offset;
        have_offset = 0;
        resyncs++;
      end
    endfunction

    // after a reset or a loss of lock the frame tags start again
    function void resync();
      if (cur_cells.size() != 0) $display("%s ch%0d: partial symbol of %0d cells dropped at resync",
                                           name, channel, cur_cells.size());
      clear();
      have_offset = 0;
      have_next = 0;
      rematch_pending = 0;
      first_tx_frame = -1;
      frames_seen.delete();
    endfunction

    function void clear();
      miso_mixed = 0;
      cur_disc_cells = 0;
      cur_full = 0;
      cur_cells.delete();
      cur_csi.delete();
      cur_flags.delete();
      cur_last.delete();
      cur_cidx.delete();
    endfunction

    function real tag_cover();
      return cg_tags.get_inst_coverage();
    endfunction

    function real mer_db(int stype);
      if (sum_err[stype] <= 0.0) return 99.0;
      return 10.0 * $log10(sum_sig[stype] / sum_err[stype]);
    endfunction
  endclass

endpackage
