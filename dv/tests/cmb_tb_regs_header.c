// Register header values for the header test, looked up by name
#include <string.h>

#include "../../sw/cmb_regs.h"

typedef struct {
  const char *name;
  unsigned long long value;
} header_value_t;

static const header_value_t header_values[] = {
#ifdef CMB_ID_VALUE
    {"CMB_ID_VALUE", CMB_ID_VALUE},
#endif
#ifdef CMB_INSTANCES
    {"CMB_INSTANCES", CMB_INSTANCES},
#endif
#ifdef CMB_TYPE_H
    {"CMB_TYPE_H", CMB_TYPE_H},
#endif
#ifdef CMB_WEIGHT_WORDS
    {"CMB_WEIGHT_WORDS", CMB_WEIGHT_WORDS},
#endif
#ifdef CMB_WEIGHT_OF
    {"CMB_WEIGHT_OF(66)", CMB_WEIGHT_OF(66u)},
    {"CMB_WEIGHT_OF(67)", CMB_WEIGHT_OF(67u)},
#endif
#ifdef CMB_WEIGHT_SHIFT
    {"CMB_WEIGHT_SHIFT(66)", CMB_WEIGHT_SHIFT(66u)},
    {"CMB_WEIGHT_SHIFT(67)", CMB_WEIGHT_SHIFT(67u)},
#endif
#ifdef CMB_DLOG_DEPTH
    {"CMB_DLOG_DEPTH(0)", CMB_DLOG_DEPTH(0u)},
    {"CMB_DLOG_DEPTH(2)", CMB_DLOG_DEPTH(2u)},
    {"CMB_DLOG_DEPTH(3)", CMB_DLOG_DEPTH(3u)},
#endif
#ifdef CMB_PROGRAM_TCAM
    {"CMB_PROGRAM_TCAM", CMB_PROGRAM_TCAM},
#endif
#ifdef CMB_SEQ_STATUS_COLLAR_MASK
    {"CMB_SEQ_STATUS_COLLAR_MASK", CMB_SEQ_STATUS_COLLAR_MASK},
#endif
#ifdef CMB_SEQ_STATUS_COLLAR_HIGH
    {"CMB_SEQ_STATUS_COLLAR_HIGH", CMB_SEQ_STATUS_COLLAR_HIGH},
#endif
#ifdef CMB_RING_CTRL_COLLAR_MASK
    {"CMB_RING_CTRL_COLLAR_MASK", CMB_RING_CTRL_COLLAR_MASK},
#endif
#ifdef CMB_RING_CTRL_COLLAR_HIGH
    {"CMB_RING_CTRL_COLLAR_HIGH", CMB_RING_CTRL_COLLAR_HIGH},
#endif
#ifdef CMB_RESUME_CFG_COLLAR_MASK
    {"CMB_RESUME_CFG_COLLAR_MASK", CMB_RESUME_CFG_COLLAR_MASK},
#endif
#ifdef CMB_SYN_KEY_COLLAR_MASK
    {"CMB_SYN_KEY_COLLAR_MASK", CMB_SYN_KEY_COLLAR_MASK},
#endif
#ifdef CMB_DLOG_COLLAR_HIGH
    {"CMB_DLOG_COLLAR_HIGH", CMB_DLOG_COLLAR_HIGH},
#endif
#ifdef CMB_ELEM_CFG_SEARCH
    {"CMB_ELEM_CFG_SEARCH", CMB_ELEM_CFG_SEARCH},
#endif
#ifdef CMB_ELEM_CFG_LATER_MATCH
    {"CMB_ELEM_CFG_LATER_MATCH", CMB_ELEM_CFG_LATER_MATCH},
#endif
#ifdef CMB_PROG_SUMMARY_SEARCH
    {"CMB_PROG_SUMMARY_SEARCH", CMB_PROG_SUMMARY_SEARCH},
#endif
#ifdef CMB_PROG_SUMMARY_SEARCH_MASKED
    {"CMB_PROG_SUMMARY_SEARCH_MASKED", CMB_PROG_SUMMARY_SEARCH_MASKED},
#endif
#ifdef CMB_PROG_SUMMARY_SEARCH_OK
    {"CMB_PROG_SUMMARY_SEARCH_OK", CMB_PROG_SUMMARY_SEARCH_OK},
#endif
#ifdef CMB_RES_TYPE_MASK
    {"CMB_RES_TYPE_MASK", CMB_RES_TYPE_MASK},
#endif
#ifdef CMB_OP_D0
    {"CMB_OP_D0", CMB_OP_D0},
#endif
#ifdef CMB_OP_D1
    {"CMB_OP_D1", CMB_OP_D1},
#endif
#ifdef CMB_OP_S0
    {"CMB_OP_S0", CMB_OP_S0},
#endif
#ifdef CMB_OP_S1
    {"CMB_OP_S1", CMB_OP_S1},
#endif
#ifdef CMB_OP_N0
    {"CMB_OP_N0", CMB_OP_N0},
#endif
#ifdef CMB_OP_N1
    {"CMB_OP_N1", CMB_OP_N1},
#endif
};

extern "C" int cmb_regs_value(const char *name, long long *value) {
  for (unsigned k = 0; k < sizeof(header_values) / sizeof(header_values[0]); k++) {
    if (strcmp(header_values[k].name, name) == 0) {
      *value = (long long)header_values[k].value;
      return 1;
    }
  }
  *value = 0;
  return 0;
}
