#include <stdint.h>

#include "pmap_regs.h"

/* the simulator may build this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

struct pmap_named {
  const char *name;
  long long value;
};

#define PMAP_NAMED(macro) {#macro, (long long)(macro)}

/* every object-like macro of the header, listed by the build from the header itself */
static const struct pmap_named pmap_constants[] = {
#include "pmap_regs_names.inc"
    {"PMAP_REG_CRC(3,2)", (long long)PMAP_REG_CRC(3, 2)},
    {"PMAP_REG_CTX_KEY(15)", (long long)PMAP_REG_CTX_KEY(15)},
    {"PMAP_REG_CTX_STATE(9)", (long long)PMAP_REG_CTX_STATE(9)},
    {"PMAP_REG_PORT_COUNTER(1,20)", (long long)PMAP_REG_PORT_COUNTER(1, 20)},
    {"PMAP_REG_GLOBAL_COUNTER(2)", (long long)PMAP_REG_GLOBAL_COUNTER(2)},
    {"PMAP_REG_CARRIER(255)", (long long)PMAP_REG_CARRIER(255)},
    {"PMAP_REG_PARSER(15,3)", (long long)PMAP_REG_PARSER(15, 3)},
    {"PMAP_REG_CLASS(9,8)", (long long)PMAP_REG_CLASS(9, 8)},
    {"PMAP_REG_PROFILE(7,7)", (long long)PMAP_REG_PROFILE(7, 7)},
    {"PMAP_REG_FORMAT(15,3)", (long long)PMAP_REG_FORMAT(15, 3)},
};

int pmap_hdr_constant_count(void) {
  return (int)(sizeof(pmap_constants) / sizeof(pmap_constants[0]));
}

const char *pmap_hdr_constant_name(int index) { return pmap_constants[index].name; }

long long pmap_hdr_constant_value(int index) { return pmap_constants[index].value; }

/* table words packed with the field macros */
unsigned pmap_hdr_carrier(unsigned enable, unsigned mode, unsigned profile, unsigned parse_start,
                          unsigned growth) {
  return PMAP_SET(PMAP_CARRIER_ENABLE, enable) | PMAP_SET(PMAP_CARRIER_MODE, mode) |
         PMAP_SET(PMAP_CARRIER_PROFILE, profile) |
         PMAP_SET(PMAP_CARRIER_PARSE_START, parse_start) | PMAP_SET(PMAP_CARRIER_GROWTH, growth);
}

unsigned pmap_hdr_parser_key(unsigned state, unsigned lookahead, unsigned valid) {
  return PMAP_SET(PMAP_PARSER_KEY_STATE, state) | PMAP_SET(PMAP_PARSER_KEY_LOOKAHEAD, lookahead) |
         PMAP_SET(PMAP_PARSER_KEY_VALID, valid);
}

unsigned pmap_hdr_parser_action(unsigned layer, unsigned fixed_length, unsigned length_mode,
                                unsigned length_offset, unsigned next_state,
                                unsigned lookahead_offset, unsigned done) {
  return PMAP_SET(PMAP_PARSER_ACTION_LAYER, layer) |
         PMAP_SET(PMAP_PARSER_ACTION_FIXED_LENGTH, fixed_length) |
         PMAP_SET(PMAP_PARSER_ACTION_LENGTH_MODE, length_mode) |
         PMAP_SET(PMAP_PARSER_ACTION_LENGTH_OFFSET, length_offset) |
         PMAP_SET(PMAP_PARSER_ACTION_NEXT_STATE, next_state) |
         PMAP_SET(PMAP_PARSER_ACTION_LOOKAHEAD_OFFSET, lookahead_offset) |
         PMAP_SET(PMAP_PARSER_ACTION_DONE, done);
}

unsigned pmap_hdr_class_result(unsigned valid, unsigned mode, unsigned profile) {
  return PMAP_SET(PMAP_CLASS_RESULT_VALID, valid) | PMAP_SET(PMAP_CLASS_RESULT_MODE, mode) |
         PMAP_SET(PMAP_CLASS_RESULT_PROFILE, profile);
}

unsigned pmap_hdr_meta(unsigned ctx_id, unsigned ctx_valid, unsigned format, unsigned crc_outcome,
                       unsigned reason, unsigned mode, unsigned length_mismatch) {
  return PMAP_SET(PMAP_META_CTX_ID, ctx_id) | PMAP_SET(PMAP_META_CTX_VALID, ctx_valid) |
         PMAP_SET(PMAP_META_FORMAT, format) | PMAP_SET(PMAP_META_CRC_OUTCOME, crc_outcome) |
         PMAP_SET(PMAP_META_REASON, reason) | PMAP_SET(PMAP_META_MODE, mode) |
         PMAP_SET(PMAP_META_LENGTH_MISMATCH, length_mismatch);
}

/* metadata fields read back with PMAP_GET, in the order of pmap_hdr_meta */
unsigned pmap_hdr_meta_field(int field, unsigned word) {
  switch (field) {
    case 0: return PMAP_GET(word, PMAP_META_CTX_ID);
    case 1: return PMAP_GET(word, PMAP_META_CTX_VALID);
    case 2: return PMAP_GET(word, PMAP_META_FORMAT);
    case 3: return PMAP_GET(word, PMAP_META_CRC_OUTCOME);
    case 4: return PMAP_GET(word, PMAP_META_REASON);
    case 5: return PMAP_GET(word, PMAP_META_MODE);
    default: return PMAP_GET(word, PMAP_META_LENGTH_MISMATCH);
  }
}

/* the element is 64 bits wide, so its fields are placed without the 32-bit PMAP_SET */
#define PMAP_FB_PUT(field, value) (((uint64_t)(value) << field##_SHIFT) & field##_MASK)

unsigned long long pmap_hdr_fb_element(unsigned cid, unsigned incarnation, unsigned kind,
                                       unsigned mode, unsigned sn, unsigned carrier) {
  return PMAP_FB_PUT(PMAP_FB_CID, cid) | PMAP_FB_PUT(PMAP_FB_INCARNATION, incarnation) |
         PMAP_FB_PUT(PMAP_FB_KIND, kind) | PMAP_FB_PUT(PMAP_FB_MODE, mode) |
         PMAP_FB_PUT(PMAP_FB_SN, sn) | PMAP_FB_PUT(PMAP_FB_CARRIER, carrier);
}

static void pmap_key_put(uint32_t key[PMAP_CLASS_KEY_WORDS], unsigned lsb, unsigned width,
                         uint32_t value) {
  for (unsigned bit = 0; bit < width; bit++) {
    unsigned position = lsb + bit;
    if ((value >> bit) & 1u) key[position / 32u] |= 1u << (position % 32u);
  }
}

/* one word of a classifier key placed with the key field positions */
unsigned pmap_hdr_class_key_word(int word, unsigned carrier, unsigned port, unsigned direction,
                                 unsigned ip_version6, unsigned protocol, unsigned src_port,
                                 unsigned dst_port, unsigned src_addr_low, unsigned dst_addr_low) {
  uint32_t key[PMAP_CLASS_KEY_WORDS] = {0};
  pmap_key_put(key, PMAP_CLASS_KEY_CARRIER_LSB, PMAP_CLASS_KEY_CARRIER_WIDTH, carrier);
  pmap_key_put(key, PMAP_CLASS_KEY_PORT_LSB, PMAP_CLASS_KEY_PORT_WIDTH, port);
  pmap_key_put(key, PMAP_CLASS_KEY_DIRECTION_LSB, PMAP_CLASS_KEY_DIRECTION_WIDTH, direction);
  pmap_key_put(key, PMAP_CLASS_KEY_IP_VERSION6_LSB, PMAP_CLASS_KEY_IP_VERSION6_WIDTH, ip_version6);
  pmap_key_put(key, PMAP_CLASS_KEY_PROTOCOL_LSB, PMAP_CLASS_KEY_PROTOCOL_WIDTH, protocol);
  pmap_key_put(key, PMAP_CLASS_KEY_SRC_PORT_LSB, PMAP_CLASS_KEY_SRC_PORT_WIDTH, src_port);
  pmap_key_put(key, PMAP_CLASS_KEY_DST_PORT_LSB, PMAP_CLASS_KEY_DST_PORT_WIDTH, dst_port);
  pmap_key_put(key, PMAP_CLASS_KEY_SRC_ADDR_LOW_LSB, PMAP_CLASS_KEY_SRC_ADDR_LOW_WIDTH,
               src_addr_low);
  pmap_key_put(key, PMAP_CLASS_KEY_DST_ADDR_LOW_LSB, PMAP_CLASS_KEY_DST_ADDR_LOW_WIDTH,
               dst_addr_low);
  return key[word];
}

#ifdef __cplusplus
}
#endif
