package vb_mode_pkg;

  import vb_pkg::*;

  // widths
  localparam int unsigned BEAT_OFFSET_W = 5;
  localparam int unsigned LAND_OFFSET_W = 8;
  localparam int unsigned ISSUE_W = 5;
  localparam int unsigned BYTE_COUNT_W = 4;
  localparam int unsigned BLOCK_COUNT_W = 5;
  localparam int unsigned CARRY_BYTES = BLOCK_BYTES - 1;
  localparam int unsigned CARRY_W = 8 * CARRY_BYTES;
  localparam int unsigned CTR_W = 32;
  localparam int unsigned JOB_LEN_W = 32;
  localparam logic [7:0] XTS_FEEDBACK = 8'h87;

  typedef logic [BEAT_OFFSET_W-1:0] beat_offset_t;
  typedef logic [LAND_OFFSET_W-1:0] land_offset_t;
  typedef logic [ISSUE_W-1:0] issue_index_t;
  typedef logic [BYTE_COUNT_W-1:0] byte_count_t;
  typedef logic [BLOCK_COUNT_W-1:0] block_bytes_t;
  typedef logic [OUT_BLOCK_W-1:0] out_block_t;

  // chunk fields kept per landing slot, mode, decrypt and split valid with first
  typedef struct packed {
    tenant_t      tenant;
    entry_t       entry;
    beat_offset_t offset;
    chunk_len_t   len;
    section_e     section;
    logic         section_last;
    logic         first;
    logic         last;
    mode_e        mode;
    logic         decrypt;
    logic         split;
    du_size_e     du_size;
    logic         own_out;
    out_t         out_slot;
    logic         express;
  } chunk_info_t;

  // gcm job fields that ride the side word of the j0 slot
  typedef struct packed {
    logic [31:0] aad_len;
    logic [31:0] length;
    logic [4:0]  tag_len;
    logic        decrypt;
  } gcm_job_t;

  // chunk fields only the pipe slot needs
  typedef struct packed {
    job_t      job;
    key_slot_t key_slot;
  } chunk_tag_t;

  // a chunk that becomes the head of its stream
  typedef struct packed {
    logic        valid;
    stream_t     stream;
    land_t       land;
    chunk_info_t info;
  } head_load_t;

  // issue plan of a head chunk: the j0 issue of a gcm job, blocks, then one
  // extra issue for the tail, the final partial block or the end marker, the
  // length and tag issues that end a gcm job, and the steal slot that ends an
  // xts job with stealing
  typedef struct packed {
    land_t        land;
    tenant_t      tenant;
    entry_t       entry;
    logic         first;
    logic         last;
    logic         unsupported;
    beat_offset_t offset;
    land_offset_t base;
    byte_count_t  carry;
    byte_count_t  tail;
    issue_index_t blocks;
    issue_index_t last_issue;
    issue_index_t mark_issue;
    logic         flush;
    logic         extra;
    logic         steal;
    logic         extra_read;
    kind_e        block_kind;
    logic         lead;
    logic         finish;
    logic         seal;
    issue_index_t tag_issue;
    out_block_t   tag_block;
    byte_count_t  tag_offset;
    logic         own_out;
    out_t         out_slot;
  } plan_t;

  // one dispatcher issue on its way to the pipe
  typedef struct packed {
    logic         valid;
    logic         slot_valid;
    logic         read;
    stream_t      stream;
    land_t        land;
    land_offset_t offset;
    kind_e        kind;
    mode_e        mode;
    logic         decrypt;
    tenant_t      tenant;
    entry_t       entry;
    block_bytes_t bytes;
    out_t         out_slot;
    out_block_t   out_block;
    logic         chunk_first;
    logic         chunk_last;
    logic         job_last;
    logic         discard;
    status_e      status;
    logic         job_start;
    logic         job_block;
    byte_count_t  merge;
    logic         to_carry;
    logic         free;
    logic         tweak_load;
  } issue_t;

  // stream context, the counter holds the next tweak in xts
  typedef struct packed {
    block_t               counter;
    block_t               chain;
    logic [CARRY_W-1:0]   carry;
    logic [JOB_LEN_W-1:0] left;
  } context_t;

  // issue plan of a chunk given the carry left by the chunks before it
  function automatic plan_t plan_chunk(
      input land_t land,
      // the job direction goes to the stream state
      /* verilator lint_off UNUSEDSIGNAL */
      input chunk_info_t info,
      /* verilator lint_on UNUSEDSIGNAL */
      input mode_e stream_mode, input logic stream_split, input byte_count_t carry_in);
    plan_t        plan;
    byte_count_t  carry;
    chunk_len_t   total;
    issue_index_t blocks;
    byte_count_t  tail;
    logic         gcm;
    logic         lead;
    logic         finish;
    logic         payload;
    logic         seal;
    logic         split;
    logic         flush;
    logic         steal;
    logic         extra;
    issue_index_t block_end;
    issue_index_t tag_issue;
    mode_e        mode;

    mode = info.first ? info.mode : stream_mode;
    split = info.first ? info.split : stream_split;
    carry = info.first ? '0 : carry_in;
    total = info.len + CHUNK_LEN_W'(carry);
    blocks = total[CHUNK_LEN_W-1:BYTE_COUNT_W];
    tail = total[BYTE_COUNT_W-1:0];

    // gcm sections start on a block, so every section end flushes its tail
    gcm = mode == MODE_GCM;
    lead = gcm && info.first;
    finish = gcm && info.last;
    payload = info.section == SEC_PAYLOAD;
    seal = finish && (info.section != SEC_TAG);
    flush = (tail != '0) &&
        ((info.last && (mode inside {MODE_CTR, MODE_XTS})) || (gcm && info.section_last));
    steal = info.last && (mode == MODE_XTS) && (tail != '0);
    extra = (tail != '0) || ((blocks == '0) && !finish);
    block_end = issue_index_t'(lead) + blocks;
    tag_issue = block_end + issue_index_t'(tail != '0) + issue_index_t'(seal);

    plan.land = land;
    plan.tenant = info.tenant;
    plan.entry = info.entry;
    plan.first = info.first;
    plan.last = info.last;
    plan.unsupported = !(mode inside {MODE_ECB, MODE_CBC, MODE_CTR, MODE_GCM, MODE_XTS}) ||
        (!gcm && !payload);
    plan.offset = info.offset;
    plan.base = LAND_OFFSET_W'(info.offset) - LAND_OFFSET_W'(carry);
    plan.carry = carry;
    plan.tail = tail;
    plan.blocks = blocks;
    if (finish) begin
      plan.last_issue = tag_issue + issue_index_t'(seal && split);
      plan.mark_issue = plan.last_issue;
    end else if (steal) begin
      plan.last_issue = block_end + 1'b1;
      plan.mark_issue = block_end + 1'b1;
    end else begin
      plan.last_issue = extra ? block_end : block_end - 1'b1;
      plan.mark_issue = (flush || (blocks == '0)) ? block_end : block_end - 1'b1;
    end
    plan.flush = flush;
    plan.extra = extra;
    plan.steal = steal;
    plan.extra_read = (blocks == '0) ? (info.len != '0) : (tail != '0);
    if (!gcm || payload) begin
      plan.block_kind = KIND_DATA;
    end else if (info.section == SEC_AAD) begin
      plan.block_kind = KIND_AAD;
    end else begin
      plan.block_kind = KIND_LEN;
    end
    plan.lead = lead;
    plan.finish = finish;
    plan.seal = seal;
    plan.tag_issue = tag_issue;
    plan.tag_block = payload ? out_block_t'(blocks) : '0;
    plan.tag_offset = payload ? tail : '0;
    plan.own_out = info.own_out;
    plan.out_slot = info.out_slot;
    return plan;
  endfunction

  // carried bytes first, then landing bytes
  function automatic block_t merge_block(input logic [CARRY_W-1:0] carry, input block_t data,
                                         input byte_count_t count);
    block_t keep;
    keep = ~({BLOCK_W{1'b1}} >> {count, 3'b000});
    return ({carry, 8'h00} & keep) | (data >> {count, 3'b000});
  endfunction

  // first tag block of a gcm encryption: the final partial payload block, then the tag
  function automatic block_t tag_head(input block_t tail, input block_t tag,
                                      input byte_count_t offset);
    block_t keep;
    keep = ~({BLOCK_W{1'b1}} >> {offset, 3'b000});
    return (tail & keep) | (tag >> {offset, 3'b000});
  endfunction

  // leading bytes of a block
  function automatic block_t byte_mask(input block_bytes_t count);
    block_t mask;
    for (int b = 0; b < BLOCK_BYTES; b++) begin
      mask[BLOCK_W-1-8*b-:8] = {8{32'(b) < 32'(count)}};
    end
    return mask;
  endfunction

  // multiplication by alpha on the little-endian tweak of IEEE 1619
  function automatic block_t xts_alpha(input block_t tweak);
    logic [BLOCK_W-1:0] value;
    value = block_to_le(tweak);
    value = {value[BLOCK_W-2:0], 1'b0} ^
        {{(BLOCK_W - 8) {1'b0}}, XTS_FEEDBACK & {8{value[BLOCK_W-1]}}};
    return block_from_le(value);
  endfunction

  function automatic block_t increment32(input block_t counter);
    return {counter[BLOCK_W-1:CTR_W], counter[CTR_W-1:0] + 1'b1};
  endfunction

endpackage
