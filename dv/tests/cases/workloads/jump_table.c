/* Switch interpreter */

#include <stdint.h>

enum opcode {
  OP_PUSH,
  OP_LOAD,
  OP_STORE,
  OP_ADD,
  OP_SUB,
  OP_MUL,
  OP_XOR,
  OP_SHR,
  OP_DUP,
  OP_SWAP,
  OP_DEC,
  OP_JNZ,
  OP_HALT
};

/* Sum a mixing function of a counter over 300 steps */
static const int32_t bytecode[] = {
    OP_PUSH, 300, OP_STORE, 0,     /* count = 300 */
    OP_PUSH, 0, OP_STORE, 1,       /* acc = 0 */
    OP_LOAD, 0, OP_DUP, OP_MUL,    /* loop: count * count */
    OP_PUSH, 3, OP_SHR,            /* >> 3 */
    OP_LOAD, 1, OP_XOR,            /* ^ acc */
    OP_LOAD, 0, OP_ADD,            /* + count */
    OP_STORE, 1,                   /* acc = ... */
    OP_LOAD, 0, OP_DEC, OP_DUP,    /* count - 1 */
    OP_STORE, 0,
    OP_JNZ, 8,                     /* repeat while count != 0 */
    OP_LOAD, 1, OP_PUSH, 7, OP_SUB,
    OP_HALT};

static int64_t __attribute__((noipa)) run(const int32_t *code) {
  int64_t stack[16];
  int64_t vars[4] = {0, 0, 0, 0};
  int sp = 0;
  int pc = 0;
  for (;;) {
    int32_t op = code[pc++];
    switch (op) {
      case OP_PUSH:
        stack[sp++] = code[pc++];
        break;
      case OP_LOAD:
        stack[sp++] = vars[code[pc++] & 3];
        break;
      case OP_STORE:
        vars[code[pc++] & 3] = stack[--sp];
        break;
      case OP_ADD:
        sp--;
        stack[sp - 1] += stack[sp];
        break;
      case OP_SUB:
        sp--;
        stack[sp - 1] -= stack[sp];
        break;
      case OP_MUL:
        sp--;
        stack[sp - 1] *= stack[sp];
        break;
      case OP_XOR:
        sp--;
        stack[sp - 1] ^= stack[sp];
        break;
      case OP_SHR:
        sp--;
        stack[sp - 1] >>= stack[sp];
        break;
      case OP_DUP:
        stack[sp] = stack[sp - 1];
        sp++;
        break;
      case OP_SWAP: {
        int64_t top = stack[sp - 1];
        stack[sp - 1] = stack[sp - 2];
        stack[sp - 2] = top;
        break;
      }
      case OP_DEC:
        stack[sp - 1] -= 1;
        break;
      case OP_JNZ:
        if (stack[--sp] != 0)
          pc = code[pc];
        else
          pc++;
        break;
      default:
        return stack[sp - 1];
    }
  }
}

/* Compute the same sum directly to check the interpreter */
static int64_t reference(void) {
  int64_t acc = 0;
  for (int64_t count = 300; count != 0; count--) acc = (((count * count) >> 3) ^ acc) + count;
  return acc - 7;
}

int main(void) {
  int64_t expected = reference();
  for (int round = 0; round < 2; round++)
    if (run(bytecode) != expected) return 1;
  return 0;
}
