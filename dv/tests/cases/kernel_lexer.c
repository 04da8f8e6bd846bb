#include "kernel_common.h"

#ifndef INPUT_SIZE
#define INPUT_SIZE 16384
#endif

#define SEED 0x9E3779B97F4A7C15ULL

enum char_class { CLASS_OTHER, CLASS_SPACE, CLASS_NEWLINE, CLASS_LETTER, CLASS_DIGIT,
                  CLASS_QUOTE, CLASS_PUNCT, CLASS_SLASH, CLASS_END, CLASS_COUNT };

enum state { STATE_START, STATE_IDENT, STATE_NUMBER, STATE_STRING, STATE_SLASH,
             STATE_COMMENT };

enum token { TOKEN_IDENT, TOKEN_NUMBER, TOKEN_STRING, TOKEN_PUNCT, TOKEN_COMMENT,
             TOKEN_LINE, TOKEN_COUNT };

static char text[INPUT_SIZE + 64];
static uint8_t class_of[256];
static uint32_t tokens[TOKEN_COUNT];

static const char punctuation[] = "(){};,=+-*<>[]&|.";

// SOURCE-LIKE TEXT
static char *emit_word(char *out, uint64_t *state, int first_low, int first_count)
{
    int length = 1 + random_below(state, 8);
    int i;

    *out++ = (char)(first_low + random_below(state, first_count));
    for (i = 1; i < length; i++) {
        uint32_t pick = random_below(state, 37);

        *out++ = pick < 26 ? (char)('a' + pick) : pick < 36 ? (char)('0' + pick - 26) : '_';
    }
    return out;
}

static void text_generate(uint64_t *state)
{
    char *out = text;
    char *end = text + INPUT_SIZE;
    int column = 0;

    while (out < end) {
        uint32_t pick = random_below(state, 100);
        char *start = out;
        int i, length;

        if (pick < 38) {
            out = emit_word(out, state, 'a', 26);
        } else if (pick < 50) {
            length = 1 + random_below(state, 5);
            for (i = 0; i < length; i++)
                *out++ = (char)('0' + random_below(state, 10));
        } else if (pick < 75) {
            *out++ = punctuation[random_below(state, sizeof(punctuation) - 1)];
        } else if (pick < 90) {
            *out++ = ' ';
        } else if (pick < 94) {
            *out++ = '"';
            length = random_below(state, 16);
            for (i = 0; i < length; i++)
                *out++ = (char)(' ' + 1 + random_below(state, 94));
            for (char *p = out - length; p < out; p++)
                if (*p == '"' || *p == '\\')
                    *p = '.';
            *out++ = '"';
        } else if (pick < 96) {
            *out++ = '/';
            *out++ = '/';
            *out++ = ' ';
            out = emit_word(out, state, 'a', 26);
            *out++ = '\n';
        } else {
            *out++ = '\n';
        }
        column += out - start;
        if (out[-1] == '\n') {
            column = 0;
        } else if (column > 72) {
            *out++ = '\n';
            column = 0;
        }
    }
    *end = 0;
}

static void class_init(void)
{
    int c;

    for (c = 0; c < 256; c++)
        class_of[c] = CLASS_OTHER;
    for (c = 'a'; c <= 'z'; c++)
        class_of[c] = CLASS_LETTER;
    for (c = 'A'; c <= 'Z'; c++)
        class_of[c] = CLASS_LETTER;
    class_of['_'] = CLASS_LETTER;
    for (c = '0'; c <= '9'; c++)
        class_of[c] = CLASS_DIGIT;
    class_of[' '] = CLASS_SPACE;
    class_of['\t'] = CLASS_SPACE;
    class_of['\n'] = CLASS_NEWLINE;
    class_of['"'] = CLASS_QUOTE;
    class_of['/'] = CLASS_SLASH;
    class_of[0] = CLASS_END;
    for (c = 0; punctuation[c]; c++)
        class_of[(uint8_t)punctuation[c]] = CLASS_PUNCT;
}

// TOKENIZER
static uint64_t tokenize(const char *in)
{
    enum state state = STATE_START;
    uint64_t value = 0;
    uint64_t check = 0;

    for (;;) {
        uint8_t c = (uint8_t)*in++;
        uint8_t cls = class_of[c];

        switch (state) {
        case STATE_START:
            if (cls == CLASS_LETTER) {
                state = STATE_IDENT;
                value = c;
            } else if (cls == CLASS_DIGIT) {
                state = STATE_NUMBER;
                value = c - '0';
            } else if (cls == CLASS_QUOTE) {
                state = STATE_STRING;
                value = 0;
            } else if (cls == CLASS_SLASH) {
                state = STATE_SLASH;
            } else if (cls == CLASS_PUNCT) {
                tokens[TOKEN_PUNCT]++;
                check += c;
            } else if (cls == CLASS_NEWLINE) {
                tokens[TOKEN_LINE]++;
            } else if (cls == CLASS_END) {
                return check;
            }
            break;

        case STATE_IDENT:
            if (cls == CLASS_LETTER || cls == CLASS_DIGIT) {
                value = value * 33 + c;
                break;
            }
            tokens[TOKEN_IDENT]++;
            check ^= value;
            state = STATE_START;
            in--;
            break;

        case STATE_NUMBER:
            if (cls == CLASS_DIGIT) {
                value = value * 10 + c - '0';
                break;
            }
            tokens[TOKEN_NUMBER]++;
            check += value;
            state = STATE_START;
            in--;
            break;

        case STATE_STRING:
            if (cls == CLASS_QUOTE) {
                tokens[TOKEN_STRING]++;
                check += value;
                state = STATE_START;
            } else if (cls == CLASS_END || cls == CLASS_NEWLINE) {
                return ~check;
            } else {
                value++;
            }
            break;

        case STATE_SLASH:
            if (cls == CLASS_SLASH) {
                state = STATE_COMMENT;
                break;
            }
            tokens[TOKEN_PUNCT]++;
            state = STATE_START;
            in--;
            break;

        case STATE_COMMENT:
            if (cls == CLASS_NEWLINE) {
                tokens[TOKEN_COMMENT]++;
                tokens[TOKEN_LINE]++;
                state = STATE_START;
            } else if (cls == CLASS_END) {
                return check;
            }
            break;
        }
    }
}

int main(void)
{
    uint64_t state = SEED;
    uint64_t check;

    class_init();
    text_generate(&state);
    check = tokenize(text);

    kernel_result = check;
    return !(tokens[TOKEN_IDENT] && tokens[TOKEN_NUMBER] && tokens[TOKEN_STRING] &&
             tokens[TOKEN_COMMENT] && tokens[TOKEN_LINE]);
}
