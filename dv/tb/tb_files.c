#include <ctype.h>
#include <glob.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* verilator builds this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

/* the returned string stays valid until the next call */
const char *tb_glob(const char *pattern, int index)
{
    static char path[1024];
    glob_t found;

    path[0] = '\0';
    if (glob(pattern, 0, NULL, &found) == 0) {
        if (index >= 0 && (size_t)index < found.gl_pathc) {
            strncpy(path, found.gl_pathv[index], sizeof path - 1);
            path[sizeof path - 1] = '\0';
        }
        globfree(&found);
    }
    return path;
}

static int number_after(const char *text, const char *key)
{
    const char *at = strstr(text, key);

    if (!at)
        return -1;
    at += strlen(key);
    while (*at == ' ' || *at == '_' || *at == ':' || *at == '=')
        at++;
    if (!isdigit((unsigned char)*at))
        return -1;
    return (int)strtol(at, NULL, 10);
}

/*
 * The rule a bad case must break: "rule N" in a comment line of the file,
 * else "rule<N>" in the file name, else a word of the file name from the
 * table below. -1 is a parse error and -2 means the file names no rule.
 */
int tb_expected_rule(const char *path)
{
    static const struct {
        const char *word;
        int rule;
    } names[] = {
        {"spacing", 1},   {"branch", 2},    {"omission", 3}, {"margin", 4},
        {"decision", 5},  {"report", 5},    {"disjoint", 6}, {"collision", 7},
        {"windows", 8},   {"entries", 8},   {"hops", 9},     {"westfirst", 9},
        {"mesh", 9},      {"uturn", 9},     {"power", 1},    {"cycle", 10},
        {"parse", -1},
    };
    char line[512];
    const char *base = strrchr(path, '/');
    FILE *file = fopen(path, "r");
    int rule = -2;

    base = base ? base + 1 : path;
    if (file) {
        while (rule == -2 && fgets(line, sizeof line, file)) {
            if (line[0] == '#')
                rule = number_after(line, "rule");
            if (rule == -1)
                rule = -2;
        }
        fclose(file);
    }
    if (rule == -2)
        rule = number_after(base, "rule");
    if (rule == -1)
        rule = -2;
    for (size_t i = 0; rule == -2 && i < sizeof names / sizeof names[0]; i++) {
        if (strstr(base, names[i].word))
            rule = names[i].rule;
    }
    return rule;
}

#ifdef __cplusplus
}
#endif
