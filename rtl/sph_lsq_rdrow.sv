// Row writes of a returned line

module sph_lsq_rdrow
  import sph_pkg::*;
  import sph_lsq_pkg::*;
(
    // Line at the head of the line buffers
    input logic                      valid_i,
    input logic                      live_i,
    input rd_line_meta_t             meta_i,
    input logic          [LineW-1:0] data_i,

    // Row step in progress
    input logic             started_i,
    input row_t             row_i,
    input logic [NumLg-1:0] acc_i,

    output row_t                row_last_o,
    output row_t                row_cur_o,
    output vl_t                 first_elem_o,
    output logic    [NumLg-1:0] need_o,
    output vrf_wr_t [NumLg-1:0] wr_o
);

  localparam int RowLog = $clog2(RowHalvesLsq);
  localparam int RegLog = $clog2(RegBytes);

  row_t row_first;

  // Place each half of the line in its row and lane group
  always_comb begin
    logic signed [OfsW:0] lo_half;
    logic signed [OfsW:0] hi_half;
    logic signed [OfsW+2:0] line_byte;
    int elem_log;
    logic [VlW+1:0] elem_base;
    elem_log  = RegLog - (meta_i.eew64 ? 3 : 2);
    elem_base = (VlW + 2)'(meta_i.uop) << elem_log;
    if (meta_i.mapped) begin
      lo_half = (OfsW + 1)'(((VlW + 2)'(meta_i.elem_lo) - elem_base) << (meta_i.eew64 ? 1 : 0));
      hi_half = (OfsW + 1)'((((VlW + 2)'(meta_i.elem_hi) - elem_base) << (meta_i.eew64 ? 1 : 0))
          - 1'b1);
    end else begin
      lo_half = (meta_i.ofs < 0) ? '0 : (OfsW + 1)'(meta_i.ofs);
      hi_half = (OfsW + 1)'(meta_i.ofs) + (OfsW + 1)'(LineWords - 1)
          + (OfsW + 1)'(meta_i.rot != '0);
      if (hi_half > (OfsW + 1)'(RegHalves - 1)) hi_half = (OfsW + 1)'(RegHalves - 1);
    end
    row_first = row_t'(lo_half >>> RowLog);
    row_last_o = row_t'(hi_half >>> RowLog);
    row_cur_o = started_i ? row_i : row_first;
    first_elem_o = vl_t'(elem_base + ((VlW + 2)'(lo_half) >> (meta_i.eew64 ? 1 : 0)));

    // Count the first byte of a mask load line from its byte offset
    line_byte = ((OfsW + 3)'(meta_i.ofs) <<< 2) + (OfsW + 3)'(meta_i.rot);
    if (meta_i.bytes) begin
      first_elem_o = vl_t'(((VlW + 2)'(meta_i.uop) << RegLog)
          + ((line_byte < 0) ? '0 : (VlW + 2)'(line_byte)));
    end
    if (first_elem_o < meta_i.elem_lo) first_elem_o = meta_i.elem_lo;

    for (int g = 0; g < NumLg; g++) begin
      wr_o[g] = '0;
      wr_o[g].ctx = meta_i.ctx;
      wr_o[g].epoch = meta_i.epoch;
      wr_o[g].preg = meta_i.vd;
      wr_o[g].row = row_cur_o;
      for (int h = 0; h < LgHalves; h++) begin
        logic signed [OfsW+1:0] half;
        logic signed [OfsW+1:0] rel;
        logic [VlW+1:0] elem;
        word_idx_t word;
        logic in_line;
        logic signed [OfsW+3:0] byte_index;
        logic [3:0] in_bytes;
        logic [VlW+1:0] byte_pos;
        half = (OfsW + 2)'(int'(row_cur_o) * RowHalvesLsq + g * LgHalves + h);
        rel  = half - (OfsW + 2)'(meta_i.ofs);
        elem = elem_base + ((VlW + 2)'(half) >> (meta_i.eew64 ? 1 : 0));
        if (meta_i.mapped) begin
          word = meta_i.words[elem[GroupIdxW-1:0]] | word_idx_t'(meta_i.eew64 && half[0]);
          in_line = meta_i.members[elem[GroupIdxW-1:0]];
        end else begin
          word = rel[WordIdxW-1:0];
          in_line = (rel >= 0) && (rel < (OfsW + 2)'(LineWords));
        end
        wr_o[g].data[32*h+:32] = data_i[32*word+:32];
        wr_o[g].half_en[h] = in_line && !meta_i.err
            && (elem >= (VlW + 2)'(meta_i.elem_lo)) && (elem < (VlW + 2)'(meta_i.elem_hi));

        // Enable the bytes of a mask load that fall in the line
        // The half past the last word of the line takes its first bytes when the load is not
        // word aligned. The other bytes of a half at either end of the body are written as
        // well, because the load row takes them back from the old destination.
        for (int k = 0; k < 4; k++) begin
          byte_index  = ((OfsW + 4)'(rel) <<< 2) + (OfsW + 4)'(k) - (OfsW + 4)'(meta_i.rot);
          in_bytes[k] = (byte_index >= 0) && (byte_index < (OfsW + 4)'(LineBytes));
        end
        byte_pos = ((VlW + 2)'(meta_i.uop) << RegLog) + ((VlW + 2)'(half) << 2);
        if (meta_i.bytes) begin
          wr_o[g].half_en[h] = (in_bytes != '0) && !meta_i.err
              && (byte_pos + (VlW + 2)'(3) >= (VlW + 2)'(meta_i.elem_lo))
              && (byte_pos < (VlW + 2)'(meta_i.elem_hi));
          wr_o[g].keep_bytes[4*h+:4] = wr_o[g].half_en[h] ? ~in_bytes : '0;
        end
      end
      need_o[g] = valid_i && (wr_o[g].half_en != '0) && !acc_i[g] && live_i;
      wr_o[g].valid = need_o[g];
    end
  end


endmodule
