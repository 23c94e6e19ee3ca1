/* Register header as seen by the register testbench */

#include <string.h>

#include "../../../sw/include/bhr_ddnp_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

typedef struct {
  const char *name;
  unsigned offset;
  unsigned access;
  int has_reset;
  unsigned reset;
} header_register_t;

typedef struct {
  const char *reg;
  const char *name;
  unsigned shift;
  unsigned width;
  unsigned mask;
} header_field_t;

#define REGISTER_ROW(name, offset, access, has_reset, reset) \
  {#name, offset, access, has_reset, reset},
#define FIELD_ROW(reg, name, shift, width) \
  {#reg, #name, shift, width, BHR_DDNP_##reg##_##name##_MASK},

static const header_register_t registers[] = {BHR_DDNP_REGISTERS(REGISTER_ROW)};
static const header_field_t fields[] = {BHR_DDNP_FIELDS(FIELD_ROW)};

/* Plain registers */
int hdr_register_count(void) { return (int)(sizeof registers / sizeof registers[0]); }
const char *hdr_register_name(int index) { return registers[index].name; }
unsigned hdr_register_offset(int index) { return registers[index].offset; }
unsigned hdr_register_access(int index) { return registers[index].access; }
int hdr_register_has_reset(int index) { return registers[index].has_reset; }
unsigned hdr_register_reset(int index) { return registers[index].reset; }

/* Fields */
int hdr_field_count(void) { return (int)(sizeof fields / sizeof fields[0]); }
const char *hdr_field_register(int index) { return fields[index].reg; }
const char *hdr_field_name(int index) { return fields[index].name; }
unsigned hdr_field_shift(int index) { return fields[index].shift; }
unsigned hdr_field_width(int index) { return fields[index].width; }
unsigned hdr_field_mask(int index) { return fields[index].mask; }

/* Access codes */
unsigned hdr_access_code(const char *access) {
  if (strcmp(access, "RO") == 0) return BHR_DDNP_ACCESS_RO;
  if (strcmp(access, "RW") == 0) return BHR_DDNP_ACCESS_RW;
  if (strcmp(access, "WO") == 0) return BHR_DDNP_ACCESS_WO;
  if (strcmp(access, "W1C") == 0) return BHR_DDNP_ACCESS_W1C;
  return 0xFFFFFFFFu;
}

/* Indexed registers and windows */
unsigned hdr_update_count_offset(int pattern) { return BHR_DDNP_UPDATE_COUNT_OFFSET(pattern); }
unsigned hdr_skip_count_offset(int pattern) { return BHR_DDNP_SKIP_COUNT_OFFSET(pattern); }
unsigned hdr_shadow_offset(int pattern, int field) { return BHR_DDNP_SHADOW_OFFSET(pattern, field); }
unsigned hdr_active_offset(int pattern, int field) { return BHR_DDNP_ACTIVE_OFFSET(pattern, field); }
unsigned hdr_entry_state_offset(int pattern) { return BHR_DDNP_ENTRY_STATE_OFFSET(pattern); }
unsigned hdr_pattern_count(void) { return BHR_DDNP_UPDATE_COUNT_NUM_P; }
unsigned hdr_field_index_count(void) { return BHR_DDNP_FIELD_COUNT; }
unsigned hdr_entry_state_mask(void) {
  return BHR_DDNP_ENTRY_STATE_DIRTY_MASK | BHR_DDNP_ENTRY_STATE_SELECT_MASK |
         BHR_DDNP_ENTRY_STATE_OWNER_FW_MASK | BHR_DDNP_ENTRY_STATE_OWNER_TAG_MASK;
}
unsigned hdr_bank_field(int index) {
  static const unsigned bank_fields[] = {
      BHR_DDNP_FIELD_T1,  BHR_DDNP_FIELD_T2,  BHR_DDNP_FIELD_M0,
      BHR_DDNP_FIELD_M1,  BHR_DDNP_FIELD_M2,  BHR_DDNP_FIELD_VAR,
      BHR_DDNP_FIELD_P11, BHR_DDNP_FIELD_P12, BHR_DDNP_FIELD_P22};
  return bank_fields[index];
}

#ifdef __cplusplus
}
#endif
