/* Hash chain lookups of a few hot keys */

#include <stdint.h>

#define BUCKETS 64
#define ENTRIES 192
#define HOT_KEYS 3
#define REQUESTS 2700

struct entry {
  struct entry *next;
  uint32_t key;
  int32_t value;
};

static struct entry pool[ENTRIES];
static struct entry *buckets[BUCKETS];

static uint32_t key_of(uint32_t n) { return n * 7 + 1000; }

static uint32_t bucket_of(uint32_t key) {
  key ^= key >> 15;
  key *= 0x2c1b3c6du;
  key ^= key >> 12;
  return key & (BUCKETS - 1);
}

/* Push each entry on the front of its chain */
static void insert(struct entry *item, uint32_t key, int32_t value) {
  uint32_t index = bucket_of(key);
  item->key = key;
  item->value = value;
  item->next = buckets[index];
  buckets[index] = item;
}

static const struct entry *__attribute__((noipa)) find(uint32_t key) {
  const struct entry *item = buckets[bucket_of(key)];
  while (item && item->key != key) item = item->next;
  return item;
}

int main(void) {
  /* Fill the table */
  for (uint32_t n = 0; n < ENTRIES; n++) insert(&pool[n], key_of(n), (int32_t)(n * 5) - 300);

  /* Serve a request mix that keeps cycling through three keys, first, second and third in their chains */
  static const uint32_t hot[HOT_KEYS] = {154, 96, 77};
  int64_t sum = 0;
  for (int request = 0; request < REQUESTS; request++) {
    uint32_t n = hot[request % HOT_KEYS];
    const struct entry *item = find(key_of(n));
    if (!item || item->value != (int32_t)(n * 5) - 300) return 1;
    sum += item->value;
  }
  return sum != 0 ? 0 : 2;
}
