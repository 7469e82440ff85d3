/* ============================================================================
 * mnd_inject_dpi.c : calls into the injection tap of one macro
 * ============================================================================
 */

#include "svdpi.h"

/* Some simulators compile this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

/* Kinds of tap, as in mnd_inject_pkg */
enum { TAP_1RW = 0, TAP_1R1W = 1 };

/* The taps export these. They are weak so that a build without the bind (no
 * tap instance, so no export) still links; it then finds no tap scope. */
extern void mnd_macro_access_1rw(unsigned int row, const svLogicVecVal *mask, int peek,
                                 svLogicVecVal *value) __attribute__((weak));
extern void mnd_macro_access_1r1w(unsigned int row, const svLogicVecVal *mask, int peek,
                                  svLogicVecVal *value) __attribute__((weak));

/* Runs the access function of the tap at scope; returns 0 when no tap is there */
int mnd_inject_access(const char *scope, int kind, unsigned int row, const svLogicVecVal *mask,
                      int peek, svLogicVecVal *value) {
  svScope target = svGetScopeFromName(scope);
  if (target == 0) return 0;
  svSetScope(target);
  if (kind == TAP_1RW && mnd_macro_access_1rw != 0) {
    mnd_macro_access_1rw(row, mask, peek, value);
  } else if (kind == TAP_1R1W && mnd_macro_access_1r1w != 0) {
    mnd_macro_access_1r1w(row, mask, peek, value);
  } else {
    return 0;
  }
  return 1;
}

#ifdef __cplusplus
}
#endif
