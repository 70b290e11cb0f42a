/* Strided array sums */

#include <stdint.h>

#define SHORTS 4096
#define WORDS 2048

static int16_t shorts[SHORTS];
static int64_t words[WORDS];

static int64_t __attribute__((noipa)) sum_shorts(const int16_t *data, int count, int stride) {
  int64_t sum = 0;
  for (int i = 0; i < count; i += stride) sum += data[i];
  return sum;
}

static int64_t __attribute__((noipa)) sum_words(const int64_t *data, int count, int stride) {
  int64_t sum = 0;
  for (int i = 0; i < count; i += stride) sum += data[i];
  return sum;
}

int main(void) {
  /* Fill both arrays with ramps that include negative values */
  for (int i = 0; i < SHORTS; i++) shorts[i] = (int16_t)(i * 7 - 9000);
  for (int i = 0; i < WORDS; i++) words[i] = (int64_t)i * 0x10001 - 0x4000000;

  /* Sum at unit and larger strides, twice each */
  int64_t total = 0;
  for (int pass = 0; pass < 2; pass++) {
    total += sum_shorts(shorts, SHORTS, 1);
    total += sum_shorts(shorts, SHORTS, 3);
    total += sum_words(words, WORDS, 1);
    total += sum_words(words, WORDS, 4);
  }

  /* Check against closed forms */
  int64_t expected = 0;
  for (int i = 0; i < SHORTS; i += 1) expected += i * 7 - 9000;
  for (int i = 0; i < SHORTS; i += 3) expected += i * 7 - 9000;
  for (int i = 0; i < WORDS; i += 1) expected += (int64_t)i * 0x10001 - 0x4000000;
  for (int i = 0; i < WORDS; i += 4) expected += (int64_t)i * 0x10001 - 0x4000000;
  return total == 2 * expected ? 0 : 1;
}
