#include "kernel_common.h"

#ifndef INPUT_SIZE
#define INPUT_SIZE 24
#endif

#define SEED        0xFF51AFD7ED558CCDULL
#define STACK_SIZE  64
#define CODE_SIZE   256
#define VARIABLES   8

enum opcode {
    OP_PUSH, OP_LOAD, OP_STORE, OP_ADD, OP_SUB, OP_MUL, OP_AND, OP_OR, OP_XOR, OP_SHL, OP_SHR,
    OP_LT, OP_EQ, OP_DUP, OP_DROP, OP_JMP, OP_JZ, OP_JNZ, OP_LOADI, OP_STOREI, OP_HALT,
};

struct machine {
    int64_t stack[STACK_SIZE];
    int64_t variables[VARIABLES];
    int64_t *memory;
};

static int32_t code[CODE_SIZE];
static int code_size;
static int64_t inputs[INPUT_SIZE];
static int64_t outputs[INPUT_SIZE];

// DISPATCH LOOP
static int64_t run(struct machine *m, const int32_t *program)
{
    const int32_t *pc = program;
    int64_t *sp = m->stack;
    int64_t x;

    for (;;) {
        switch ((enum opcode)*pc++) {
        case OP_PUSH:
            *sp++ = *pc++;
            break;
        case OP_LOAD:
            *sp++ = m->variables[*pc++];
            break;
        case OP_STORE:
            m->variables[*pc++] = *--sp;
            break;
        case OP_ADD:
            x = *--sp;
            sp[-1] += x;
            break;
        case OP_SUB:
            x = *--sp;
            sp[-1] -= x;
            break;
        case OP_MUL:
            x = *--sp;
            sp[-1] *= x;
            break;
        case OP_AND:
            x = *--sp;
            sp[-1] &= x;
            break;
        case OP_OR:
            x = *--sp;
            sp[-1] |= x;
            break;
        case OP_XOR:
            x = *--sp;
            sp[-1] ^= x;
            break;
        case OP_SHL:
            x = *--sp;
            sp[-1] <<= x;
            break;
        case OP_SHR:
            x = *--sp;
            sp[-1] = (int64_t)((uint64_t)sp[-1] >> x);
            break;
        case OP_LT:
            x = *--sp;
            sp[-1] = sp[-1] < x;
            break;
        case OP_EQ:
            x = *--sp;
            sp[-1] = sp[-1] == x;
            break;
        case OP_DUP:
            sp[0] = sp[-1];
            sp++;
            break;
        case OP_DROP:
            sp--;
            break;
        case OP_JMP:
            pc = program + *pc;
            break;
        case OP_JZ:
            pc = *--sp ? pc + 1 : program + *pc;
            break;
        case OP_JNZ:
            pc = *--sp ? program + *pc : pc + 1;
            break;
        case OP_LOADI:
            sp[-1] = m->memory[sp[-1]];
            break;
        case OP_STOREI:
            x = *--sp;
            m->memory[*--sp] = x;
            break;
        case OP_HALT:
            return sp > m->stack ? sp[-1] : 0;
        }
    }
}

// ASSEMBLER
static void emit(int32_t word)
{
    code[code_size++] = word;
}

static void emit2(enum opcode op, int32_t operand)
{
    emit(op);
    emit(operand);
}

static int here(void)
{
    return code_size;
}

static void patch(int at, int target)
{
    code[at] = target;
}

enum { V_INDEX, V_N, V_STEPS, V_PEAK, V_TOTAL };

// Collatz step counts and peaks of every input, written back to memory
static void program_build(void)
{
    int loop, inner, odd, joined, no_peak, inner_exit, done;

    emit2(OP_PUSH, 0);
    emit2(OP_STORE, V_INDEX);
    emit2(OP_PUSH, 0);
    emit2(OP_STORE, V_TOTAL);

    loop = here();
    emit2(OP_LOAD, V_INDEX);
    emit2(OP_PUSH, INPUT_SIZE);
    emit(OP_LT);
    emit2(OP_JZ, 0);
    done = here() - 1;

    emit2(OP_LOAD, V_INDEX);
    emit(OP_LOADI);
    emit(OP_DUP);
    emit2(OP_STORE, V_N);
    emit2(OP_STORE, V_PEAK);
    emit2(OP_PUSH, 0);
    emit2(OP_STORE, V_STEPS);

    inner = here();
    emit2(OP_LOAD, V_N);
    emit2(OP_PUSH, 1);
    emit(OP_EQ);
    emit2(OP_JNZ, 0);
    inner_exit = here() - 1;

    emit2(OP_LOAD, V_N);
    emit2(OP_PUSH, 1);
    emit(OP_AND);
    emit2(OP_JNZ, 0);
    odd = here() - 1;

    emit2(OP_LOAD, V_N);
    emit2(OP_PUSH, 1);
    emit(OP_SHR);
    emit2(OP_STORE, V_N);
    emit2(OP_JMP, 0);
    joined = here() - 1;

    patch(odd, here());
    emit2(OP_LOAD, V_N);
    emit(OP_DUP);
    emit2(OP_PUSH, 1);
    emit(OP_SHL);
    emit(OP_ADD);
    emit2(OP_PUSH, 1);
    emit(OP_ADD);
    emit(OP_DUP);
    emit2(OP_STORE, V_N);
    emit2(OP_LOAD, V_PEAK);
    emit(OP_LT);
    emit2(OP_JNZ, 0);
    no_peak = here() - 1;
    emit2(OP_LOAD, V_N);
    emit2(OP_STORE, V_PEAK);

    patch(joined, here());
    patch(no_peak, here());
    emit2(OP_LOAD, V_STEPS);
    emit2(OP_PUSH, 1);
    emit(OP_ADD);
    emit2(OP_STORE, V_STEPS);
    emit2(OP_JMP, inner);

    patch(inner_exit, here());
    emit2(OP_LOAD, V_INDEX);
    emit2(OP_LOAD, V_STEPS);
    emit2(OP_PUSH, 32);
    emit(OP_SHL);
    emit2(OP_LOAD, V_PEAK);
    emit(OP_XOR);
    emit(OP_STOREI);
    emit2(OP_LOAD, V_TOTAL);
    emit2(OP_LOAD, V_STEPS);
    emit(OP_ADD);
    emit2(OP_STORE, V_TOTAL);
    emit2(OP_LOAD, V_INDEX);
    emit2(OP_PUSH, 1);
    emit(OP_ADD);
    emit2(OP_STORE, V_INDEX);
    emit2(OP_JMP, loop);

    patch(done, here());
    emit2(OP_LOAD, V_TOTAL);
    emit(OP_HALT);
}

// the same computation in C, for the check
static int64_t collatz_steps(int64_t n, int64_t *peak)
{
    int64_t steps = 0;

    *peak = n;
    while (n != 1) {
        if (n & 1) {
            n = 3 * n + 1;
            if (n > *peak)
                *peak = n;
        } else {
            n >>= 1;
        }
        steps++;
    }
    return steps;
}

int main(void)
{
    uint64_t state = SEED;
    struct machine machine;
    int64_t total, expected = 0;
    int i;

    for (i = 0; i < INPUT_SIZE; i++)
        inputs[i] = outputs[i] = 1 + random_below(&state, 100000);

    program_build();
    machine.memory = outputs;
    total = run(&machine, code);

    for (i = 0; i < INPUT_SIZE; i++) {
        int64_t peak;
        int64_t steps = collatz_steps(inputs[i], &peak);

        expected += steps;
        if (outputs[i] != ((steps << 32) ^ peak))
            return 1;
    }
    kernel_result = total;
    return total != expected;
}
