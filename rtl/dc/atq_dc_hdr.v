// ============================================================================
// atq_dc_hdr.v : cell header, CRC-32 and sideband
// ============================================================================
`include "atq_defs.vh"

module atq_dc_hdr (
    input  wire [   `ATQ_PORT_W-1:0] src,
    input  wire [    `ATQ_VOQ_W-1:0] voq,
    input  wire                      first,
    input  wire                      last,
    input  wire                      prot,
    input  wire                      paired,
    input  wire [   `ATQ_PAIR_W-1:0] pair,
    input  wire                      ierr,
    input  wire [  `ATQ_INDEX_W-1:0] index,
    input  wire [  `ATQ_BYTES_W-1:0] bytes,
    input  wire [    `ATQ_LEN_W-1:0] pkt_len,
    input  wire [    `ATQ_SEQ_W-1:0] seq,
    input  wire [     `ATQ_TS_W-1:0] ts,
    input  wire [    `ATQ_CRC_W-1:0] payload_crc,
    output wire [   `ATQ_BEAT_W-1:0] header,
    output wire [`ATQ_SB_CODE_W-1:0] sb
);

  localparam [`ATQ_CRC_W-1:0] CRC_INIT = 32'hFFFFFFFF;

  // --------------------------------------------------------------------------
  // Header fields
  // --------------------------------------------------------------------------
  reg [   `ATQ_BEAT_W-1:0] header_body;
  reg [`ATQ_SB_DATA_W-1:0] sb_data;

  always @* begin
    header_body                  = {`ATQ_BEAT_W{1'b0}};
    header_body[`ATQ_HDR_DEST]   = voq[`ATQ_PORT_W-1:0];
    header_body[`ATQ_HDR_SRC]    = src;
    header_body[`ATQ_HDR_CLASS]  = voq[`ATQ_VOQ_W-1:`ATQ_PORT_W];
    header_body[`ATQ_HDR_FIRST]  = first;
    header_body[`ATQ_HDR_LAST]   = last;
    header_body[`ATQ_HDR_PROT]   = prot;
    header_body[`ATQ_HDR_PAIRED] = paired;
    header_body[`ATQ_HDR_IERR]   = ierr;
    header_body[`ATQ_HDR_INDEX]  = index;
    header_body[`ATQ_HDR_BYTES]  = bytes;
    header_body[`ATQ_HDR_LEN]    = pkt_len;
    header_body[`ATQ_HDR_PAIR]   = pair;
    header_body[`ATQ_HDR_SEQ]    = seq;
    header_body[`ATQ_HDR_TS]     = ts;

    sb_data                      = {`ATQ_SB_DATA_W{1'b0}};
    sb_data[`ATQ_SB_DEST]        = voq[`ATQ_PORT_W-1:0];
    sb_data[`ATQ_SB_SRC]         = src;
    sb_data[`ATQ_SB_CLASS]       = voq[`ATQ_VOQ_W-1:`ATQ_PORT_W];
    sb_data[`ATQ_SB_PAIRED]      = paired;
    sb_data[`ATQ_SB_PAIR]        = pair;
    sb_data[`ATQ_SB_PROT]        = prot;
  end

  // --------------------------------------------------------------------------
  // Cell CRC
  // --------------------------------------------------------------------------
  // The CRC is linear, so the header term is advanced over 64 zero bytes and
  // added to the payload term stored at fill time. This lets the timestamp
  // be chosen in the cycle before the send.
  wire [`ATQ_CRC_W-1:0] header_crc;

  atq_dc_crc #(
      .DATA_W(`ATQ_BEAT_W),
      .ZERO_W(`ATQ_PAYLOAD_W),
      .INIT  (CRC_INIT)
  ) u_crc_header (
      .data(header_body),
      .crc (header_crc)
  );

  wire [`ATQ_CRC_W-1:0] cell_crc = ~(header_crc ^ payload_crc);

  assign header = {cell_crc, header_body[`ATQ_BEAT_W-`ATQ_CRC_W-1:0]};

  // --------------------------------------------------------------------------
  // Sideband code
  // --------------------------------------------------------------------------
  atq_secded_enc #(
      .DATA_W(`ATQ_SB_DATA_W)
  ) u_sb_enc (
      .data(sb_data),
      .code(sb)
  );

endmodule
