// What the commit proofs see of a pixel FIFO entry

package bsu_commit_pkg;
  import bsu_pkg::*;

  typedef struct packed {
    logic has_abort;
    logic has_pixel;
    logic start;
    logic last;
    logic line_end;
    logic origin;
    logic row_r;
    logic row_2r;
  } entry_view_t;

  function automatic entry_view_t entry_view(input pixel_hdr_t hdr, input int unsigned radius);
    return '{
        has_abort: hdr.abort_valid,
        has_pixel: hdr.pixel_valid,
        start: hdr.frame_start,
        last: hdr.frame_end,
        line_end: hdr.line_end,
        origin: (hdr.row == '0) && (hdr.col == '0),
        row_r: 32'(hdr.row) >= radius,
        row_2r: 32'(hdr.row) >= 2 * radius
    };
  endfunction

endpackage
