// =============================================================================
// regs_top_frame.svh: CRC-32 and test frames
// =============================================================================

typedef byte unsigned bytes_t[$];

localparam bit [15:0] PayloadType = 16'h88B6;

function automatic bit [31:0] frame_fcs(bytes_t data, int count);
  bit [31:0] crc = '1;
  for (int i = 0; i < count; i++) begin
    crc ^= 32'(data[i]);
    for (int bit_index = 0; bit_index < 8; bit_index++)
      crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
  end
  return ~crc;
endfunction

// Wire length len runs from the DA to the FCS, tags included
function automatic bytes_t make_frame(bit [47:0] da, int len, bit vlan = 1'b0, bit [15:0] tci = '0,
                                      bit rtag = 1'b0, bit [15:0] handle = '0,
                                      bit [15:0] seq = '0, bit bad_fcs = 1'b0);
  bytes_t    bytes;
  bit [47:0] sa = 48'h02_00_5E_00_00_00 | 48'($urandom_range(65535, 1));
  bit [31:0] fcs;

  for (int i = 5; i >= 0; i--) bytes.push_back(da[8*i+:8]);
  for (int i = 5; i >= 0; i--) bytes.push_back(sa[8*i+:8]);
  if (vlan) begin
    bytes.push_back(8'h81);
    bytes.push_back(8'h00);
    bytes.push_back(tci[15:8]);
    bytes.push_back(tci[7:0]);
  end
  if (rtag) begin
    bytes.push_back(EtherTypeRtag[15:8]);
    bytes.push_back(EtherTypeRtag[7:0]);
    bytes.push_back(handle[15:8]);
    bytes.push_back(handle[7:0]);
    bytes.push_back(seq[15:8]);
    bytes.push_back(seq[7:0]);
  end
  bytes.push_back(PayloadType[15:8]);
  bytes.push_back(PayloadType[7:0]);
  while (bytes.size() < len - 4) bytes.push_back(8'($urandom()));

  fcs = frame_fcs(bytes, bytes.size());
  if (bad_fcs) fcs ^= 32'h1 << $urandom_range(31, 0);
  for (int i = 0; i < 4; i++) bytes.push_back(fcs[8*i+:8]);
  return bytes;
endfunction

// Stored length, without FCS and redundancy tag
function automatic int stored_length(int len, bit rtag = 1'b0);
  return len - 4 - (rtag ? 6 : 0);
endfunction
