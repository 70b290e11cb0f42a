/* Hundreds of small functions */

#include <stdint.h>

static volatile int64_t weights[16] = {3, -1, 4, 1, -5, 9, 2, -6, 5, 3, -5, 8, 9, -7, 9, 3};

typedef int64_t (*step_fn)(int64_t);

/* Define 16 functions per group, 256 in all */
#define STEP(n)                                                          \
  static int64_t __attribute__((noipa)) step_##n(int64_t x) {            \
    if (x & (n % 3 + 1)) return x + weights[(n) & 15] * (n % 7 + 1);     \
    return x - (n);                                                      \
  }
#define GROUP(g)                                                                                       \
  STEP(g##0) STEP(g##1) STEP(g##2) STEP(g##3) STEP(g##4) STEP(g##5) STEP(g##6) STEP(g##7) STEP(g##8) \
  STEP(g##9) STEP(g##a) STEP(g##b) STEP(g##c) STEP(g##d) STEP(g##e) STEP(g##f)
#define GROUP_CALLS(g, x)                                                                              \
  x = step_##g##0(x); x = step_##g##1(x); x = step_##g##2(x); x = step_##g##3(x);                     \
  x = step_##g##4(x); x = step_##g##5(x); x = step_##g##6(x); x = step_##g##7(x);                     \
  x = step_##g##8(x); x = step_##g##9(x); x = step_##g##a(x); x = step_##g##b(x);                     \
  x = step_##g##c(x); x = step_##g##d(x); x = step_##g##e(x); x = step_##g##f(x);
#define GROUP_TABLE(g)                                                                                 \
  step_##g##0, step_##g##1, step_##g##2, step_##g##3, step_##g##4, step_##g##5, step_##g##6,          \
  step_##g##7, step_##g##8, step_##g##9, step_##g##a, step_##g##b, step_##g##c, step_##g##d,          \
  step_##g##e, step_##g##f,

GROUP(0x0) GROUP(0x1) GROUP(0x2) GROUP(0x3) GROUP(0x4) GROUP(0x5) GROUP(0x6) GROUP(0x7)
GROUP(0x8) GROUP(0x9) GROUP(0xa) GROUP(0xb) GROUP(0xc) GROUP(0xd) GROUP(0xe) GROUP(0xf)

static const step_fn steps[256] = {
    GROUP_TABLE(0x0) GROUP_TABLE(0x1) GROUP_TABLE(0x2) GROUP_TABLE(0x3)
    GROUP_TABLE(0x4) GROUP_TABLE(0x5) GROUP_TABLE(0x6) GROUP_TABLE(0x7)
    GROUP_TABLE(0x8) GROUP_TABLE(0x9) GROUP_TABLE(0xa) GROUP_TABLE(0xb)
    GROUP_TABLE(0xc) GROUP_TABLE(0xd) GROUP_TABLE(0xe) GROUP_TABLE(0xf)};

/* Call every function directly, in source order */
static int64_t __attribute__((noipa)) direct_pass(int64_t x) {
  GROUP_CALLS(0x0, x) GROUP_CALLS(0x1, x) GROUP_CALLS(0x2, x) GROUP_CALLS(0x3, x)
  GROUP_CALLS(0x4, x) GROUP_CALLS(0x5, x) GROUP_CALLS(0x6, x) GROUP_CALLS(0x7, x)
  GROUP_CALLS(0x8, x) GROUP_CALLS(0x9, x) GROUP_CALLS(0xa, x) GROUP_CALLS(0xb, x)
  GROUP_CALLS(0xc, x) GROUP_CALLS(0xd, x) GROUP_CALLS(0xe, x) GROUP_CALLS(0xf, x)
  return x;
}

/* Call every function through the table */
static int64_t __attribute__((noipa)) table_pass(int64_t x) {
  for (int i = 0; i < 256; i++) x = steps[i](x);
  return x;
}

int main(void) {
  int64_t direct = 11;
  int64_t indirect = 11;
  for (int pass = 0; pass < 12; pass++) {
    direct = direct_pass(direct);
    indirect = table_pass(indirect);
  }
  return direct == indirect ? 0 : 1;
}
