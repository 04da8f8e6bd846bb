#include "kernel_common.h"

#ifndef INPUT_SIZE
#define INPUT_SIZE 800
#endif

#define SEED        0xBF58476D1CE4E5B9ULL
#define VALUE_SIZE  48
#define RECORD_SIZE 64

static const char *const key_names[] = {
    "hostname", "port", "timeout", "retries", "log_level", "log_file", "user", "group",
    "max_connections", "buffer_size", "cache_dir", "cache_size", "listen", "ssl", "ssl_cert",
    "ssl_key", "root", "index", "compress", "keepalive", "workers", "pid_file", "mode", "domain",
};
#define KEY_COUNT (sizeof(key_names) / sizeof(key_names[0]))

struct record {
    char value[VALUE_SIZE];
    uint32_t length;
    uint32_t updates;
};

static char text[INPUT_SIZE * 80];
static struct record records[KEY_COUNT];
static char scratch[RECORD_SIZE * KEY_COUNT + 1];

// STRING AND MEMORY ROUTINES
static size_t string_length(const char *s)
{
    const char *p = s;

    while (*p)
        p++;
    return p - s;
}

static int string_compare(const char *x, const char *y)
{
    while (*x && *x == *y) {
        x++;
        y++;
    }
    return (uint8_t)*x - (uint8_t)*y;
}

static char *string_find(const char *s, int c)
{
    for (; *s; s++)
        if (*s == (char)c)
            return (char *)s;
    return c ? NULL : (char *)s;
}

static char *string_copy(char *dst, const char *src)
{
    char *d = dst;

    while ((*d++ = *src++))
        ;
    return dst;
}

static void *memory_copy(void *dst, const void *src, size_t n)
{
    uint8_t *d = dst;
    const uint8_t *s = src;

    while (n--)
        *d++ = *s++;
    return dst;
}

static void *memory_fill(void *dst, int c, size_t n)
{
    uint8_t *d = dst;

    while (n--)
        *d++ = (uint8_t)c;
    return dst;
}

static int memory_compare(const void *x, const void *y, size_t n)
{
    const uint8_t *a = x;
    const uint8_t *b = y;

    for (; n; n--, a++, b++)
        if (*a != *b)
            return *a - *b;
    return 0;
}

static char *skip_blanks(char *s)
{
    while (*s == ' ' || *s == '\t')
        s++;
    return s;
}

// CONFIGURATION TEXT
static char *emit(char *out, const char *s)
{
    size_t length = string_length(s);

    memory_copy(out, s, length);
    return out + length;
}

static void text_generate(uint64_t *state)
{
    char *out = text;
    int line;

    for (line = 0; line < INPUT_SIZE; line++) {
        uint32_t pick = random_below(state, 100);
        int i, length;

        if (pick < 8) {
            out = emit(out, "# ");
            length = 4 + random_below(state, 40);
            for (i = 0; i < length; i++)
                *out++ = (char)('a' + random_below(state, 26));
        } else if (pick >= 12) {
            out = emit(out, key_names[random_below(state, KEY_COUNT)]);
            if (pick < 15)
                *out++ = '_';
            for (i = random_below(state, 3); i > 0; i--)
                *out++ = ' ';
            *out++ = '=';
            for (i = random_below(state, 3); i > 0; i--)
                *out++ = ' ';
            length = 1 + random_below(state, 30);
            for (i = 0; i < length; i++) {
                uint32_t c = random_below(state, 40);

                *out++ = c < 26 ? (char)('a' + c) : c < 36 ? (char)('0' + c - 26) : "/._-"[c - 36];
            }
        }
        *out++ = '\n';
    }
    *out = 0;
}

// PARSER
static int line_apply(char *line)
{
    char *equals = string_find(line, '=');
    char *key_end;
    char *value;
    size_t length;
    size_t k;

    line = skip_blanks(line);
    if (*line == '#' || *line == 0 || !equals)
        return 0;

    key_end = equals;
    while (key_end > line && key_end[-1] == ' ')
        key_end--;
    *key_end = 0;
    value = skip_blanks(equals + 1);

    for (k = 0; k < KEY_COUNT; k++)
        if (string_compare(line, key_names[k]) == 0)
            break;
    if (k == KEY_COUNT)
        return -1;

    length = string_length(value);
    if (length >= VALUE_SIZE)
        length = VALUE_SIZE - 1;
    if (records[k].length == length && memory_compare(records[k].value, value, length) == 0)
        return 1;
    memory_fill(records[k].value, 0, VALUE_SIZE);
    memory_copy(records[k].value, value, length);
    records[k].length = length;
    records[k].updates++;
    return 1;
}

static uint64_t records_dump(void)
{
    uint64_t check = 0;
    char *out = scratch;
    size_t k;

    for (k = 0; k < KEY_COUNT; k++) {
        string_copy(out, key_names[k]);
        out += string_length(out);
        *out++ = '=';
        string_copy(out, records[k].value);
        out += string_length(out);
        *out++ = '\n';
    }
    *out = 0;
    for (out = scratch; *out; out++)
        check = check * 131 + (uint8_t)*out;
    return check;
}

int main(void)
{
    uint64_t state = SEED;
    int applied = 0;
    int unknown = 0;
    char *line = text;

    text_generate(&state);

    while (*line) {
        char *end = string_find(line, '\n');
        int result;

        *end = 0;
        result = line_apply(line);
        applied += result > 0;
        unknown += result < 0;
        line = end + 1;
    }

    kernel_result = records_dump() + applied;
    return !(applied && unknown);
}
