/* Values crossing between narrow and wide */

#include <stdint.h>

#define STEPS 160

static int64_t values[4 * STEPS];
static volatile int64_t counter;

static int64_t __attribute__((noipa)) sum_values(const int64_t *data, int count) {
  int64_t sum = 0;
  for (int i = 0; i < count; i++) sum += data[i];
  return sum;
}

/* Step a counter in memory so one load sees a steady stride */
static int64_t __attribute__((noipa)) walk_counter(int64_t start, int64_t step, int count) {
  int64_t sum = 0;
  counter = start;
  for (int i = 0; i < count; i++) {
    int64_t value = counter;
    sum += value;
    counter = value + step;
  }
  return sum;
}

int main(void) {
  /* Ramp up across 32767 and back, then down across -32768 and back */
  for (int i = 0; i < STEPS; i++) {
    values[i] = 32687 + i;
    values[STEPS + i] = 32846 - i;
    values[2 * STEPS + i] = -32688 - i;
    values[3 * STEPS + i] = -32847 + i;
  }

  int64_t total = 0;
  for (int pass = 0; pass < 20; pass++) {
    total += sum_values(values, 4 * STEPS);
    total += walk_counter(32700, 1, 150);
    total += walk_counter(32850, -1, 150);
    total += walk_counter(-32700, -1, 150);
    total += walk_counter(-32850, 1, 150);
  }

  /* Each counter walk pairs with its mirror image except for the sign */
  int64_t expected = 0;
  for (int i = 0; i < 4 * STEPS; i++) expected += values[i];
  int64_t walks = 0;
  for (int i = 0; i < 150; i++) walks += (32700 + i) + (32850 - i) + (-32700 - i) + (-32850 + i);
  return total == 20 * (expected + walks) ? 0 : 1;
}
