// Link code model

typedef struct packed {
  bit [1:0] vc;
  bit head;
  bit tail;
  bit [`MAR_FLIT_W-1:0] payload;
} flit_t;

typedef struct packed {
  bit good;
  bit corrected;
  bit valid;
  bit [1:0] vc;
  bit head;
  bit tail;
  bit [3:0] seq;
  bit [`MAR_FLIT_W-1:0] payload;
} fwd_fields_t;

typedef struct packed {
  bit good;
  bit corrected;
  bit [15:0] credit;
  bit [3:0] ack;
  bit [1:0] rq;
  bit [4:0] cong;
} rev_fields_t;

// Position of data bit j in every code, and the data bit at each position
int code_position[256];
int code_data_bit[512];

function automatic void code_tables();
  int position = 1;
  for (int p = 0; p < 512; p++) code_data_bit[p] = -1;
  for (int j = 0; j < 256; j++) begin
    position++;
    while ((position & (position - 1)) == 0) position++;
    code_position[j] = position;
    code_data_bit[position] = j;
  end
endfunction

// Compute the Hamming check bits of k data bits
function automatic bit [8:0] code_hamming(input bit [255:0] data, input int k);
  bit [8:0] check = '0;
  for (int j = 0; j < k; j++) if (data[j]) check ^= 9'(code_position[j]);
  return check;
endfunction

// Decode one code in place: 0 clean, 1 corrected, 2 uncorrectable
function automatic int code_decode(inout bit [255:0] data, input bit [8:0] check, input bit parity,
                                   input int k, input int r);
  bit [8:0] mask = 9'((1 << r) - 1);
  bit [8:0] syndrome = (code_hamming(data, k) ^ check) & mask;
  bit odd = (^data) ^ (^(check & mask)) ^ parity;
  if (syndrome == 0) return odd ? 1 : 0;
  if (!odd) return 2;
  if (int'(syndrome) > k + r) return 2;
  if (code_data_bit[syndrome] >= 0 && code_data_bit[syndrome] < k) data[code_data_bit[syndrome]] ^= 1'b1;
  return 1;
endfunction

// Encode a forward word from its fields
function automatic bit [`MAR_FWD_W-1:0] fwd_encode(input bit valid, input bit [1:0] vc, input bit head,
                                                   input bit tail, input bit [3:0] seq,
                                                   input bit [`MAR_FLIT_W-1:0] payload);
  bit [`MAR_FWD_W-1:0] word = '0;
  bit [255:0] control;
  bit [8:0] check;
  word[`MAR_FWD_PAYLOAD] = payload;
  word[`MAR_FWD_VALID] = valid;
  word[`MAR_FWD_VC] = vc;
  word[`MAR_FWD_HEAD] = head;
  word[`MAR_FWD_TAIL] = tail;
  word[`MAR_FWD_SEQ] = seq;

  control = 256'(word[296:256]);
  check = code_hamming(control, 41);
  word[302:297] = check[5:0];
  word[303] = (^control) ^ (^check[5:0]);

  check = code_hamming(word[255:0], 256);
  word[312:304] = check;
  word[313] = (^word[255:0]) ^ (^check);
  return word;
endfunction

function automatic bit [`MAR_FWD_W-1:0] fwd_encode_flit(input flit_t flit, input bit [3:0] seq);
  return fwd_encode(1'b1, flit.vc, flit.head, flit.tail, seq, flit.payload);
endfunction

// Decode a forward word into its corrected fields
function automatic fwd_fields_t fwd_decode(input bit [`MAR_FWD_W-1:0] word);
  fwd_fields_t fields;
  bit [255:0] control = 256'(word[296:256]);
  bit [255:0] data = word[255:0];
  int control_result = code_decode(control, 9'(word[302:297]), word[303], 41, 6);
  int data_result = code_decode(data, word[312:304], word[313], 256, 9);
  fields.good = control_result != 2 && data_result != 2;
  fields.corrected = fields.good && (control_result == 1 || data_result == 1);
  fields.payload = {control[31:0], data};
  fields.valid = control[32];
  fields.vc = control[34:33];
  fields.head = control[35];
  fields.tail = control[36];
  fields.seq = control[40:37];
  return fields;
endfunction

// Encode and decode a reverse word
function automatic bit [`MAR_REV_W-1:0] rev_encode(input bit [15:0] credit, input bit [3:0] ack,
                                                   input bit [1:0] rq, input bit [4:0] cong);
  bit [`MAR_REV_W-1:0] word = '0;
  bit [8:0] check;
  word[`MAR_REV_CREDIT] = credit;
  word[`MAR_REV_ACK] = ack;
  word[`MAR_REV_RQ] = rq;
  word[`MAR_REV_CONG] = cong;
  check = code_hamming(256'(word[26:0]), 27);
  word[32:27] = check[5:0];
  word[33] = (^word[26:0]) ^ (^check[5:0]);
  return word;
endfunction

function automatic rev_fields_t rev_decode(input bit [`MAR_REV_W-1:0] word);
  rev_fields_t fields;
  bit [255:0] data = 256'(word[26:0]);
  int result = code_decode(data, 9'(word[32:27]), word[33], 27, 6);
  fields.good = result != 2;
  fields.corrected = result == 1;
  fields.credit = data[15:0];
  fields.ack = data[19:16];
  fields.rq = data[21:20];
  fields.cong = data[26:22];
  return fields;
endfunction
