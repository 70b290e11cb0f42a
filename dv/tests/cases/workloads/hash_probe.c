/* Open-addressing hash probes */

#include <stdint.h>

#define SLOTS 1024
#define KEYS 600
#define LOOKUPS 3000

struct slot {
  uint64_t key;
  uint32_t value;
  uint32_t used;
};

static struct slot table[SLOTS];

static uint32_t hash(uint64_t key) {
  key ^= key >> 29;
  key *= 0xbf58476d1ce4e5b9ull;
  key ^= key >> 32;
  return (uint32_t)key & (SLOTS - 1);
}

static void __attribute__((noipa)) insert(uint64_t key, uint32_t value) {
  uint32_t index = hash(key);
  while (table[index].used && table[index].key != key) index = (index + 1) & (SLOTS - 1);
  table[index].key = key;
  table[index].value = value;
  table[index].used = 1;
}

/* Return the value for key, or -1 when absent */
static int64_t __attribute__((noipa)) lookup(uint64_t key) {
  uint32_t index = hash(key);
  while (table[index].used) {
    if (table[index].key == key) return table[index].value;
    index = (index + 1) & (SLOTS - 1);
  }
  return -1;
}

static uint64_t key_of(uint32_t n) { return (uint64_t)n * 0x9e3779b97f4a7c15ull + 17; }

int main(void) {
  for (uint32_t n = 0; n < KEYS; n++) insert(key_of(n), n * 3 + 1);

  /* Probe present and absent keys in a scrambled order */
  uint32_t state = 7;
  int64_t hits = 0;
  int64_t sum = 0;
  for (int i = 0; i < LOOKUPS; i++) {
    state = state * 1103515245u + 12345u;
    uint32_t n = (state >> 8) % (2 * KEYS);
    int64_t value = lookup(key_of(n));
    if (n < KEYS) {
      if (value != n * 3 + 1) return 1;
      hits++;
      sum += value;
    } else if (value != -1) {
      return 2;
    }
  }
  return hits > 0 && sum > 0 ? 0 : 3;
}
