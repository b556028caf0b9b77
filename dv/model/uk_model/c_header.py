import re


def c_to_python(expression):
    expression = re.sub(r"/\*.*?\*/", "", expression)
    expression = re.sub(r"\(unsigned\)", "", expression)
    expression = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)[uU]\b", r"\1", expression)
    return expression.replace("/", "//").replace("\\\n", " ").strip()


def parse_header(text):
    """Constants and function-like macros of the header as Python values and callables."""
    constants, macros = {}, {}
    text = text.replace("\\\n", " ")
    for line in text.splitlines():
        found = re.match(r"\s*#define\s+(\w+)(\(([^)]*)\))?\s*(.*)$", line)
        if not found or found.group(1) == "UK_MIN_REGS_H":
            continue
        name, arguments, body = found.group(1), found.group(3), c_to_python(found.group(4))
        if arguments is not None:
            macros[name] = eval(f"lambda {arguments}: {body}", {})  # noqa: S307
        else:
            constants[name] = eval(body, {}, dict(constants))  # noqa: S307
    return constants, macros
