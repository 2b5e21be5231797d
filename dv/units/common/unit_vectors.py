"""Case-file reading and vector-file writing shared by the unit generators."""

from pathlib import Path


def case_steps(lines):
    """Number, command and arguments of every case line that is not blank or a comment."""
    for number, line in enumerate(lines, 1):
        tokens = line.split("#")[0].split()
        if tokens:
            yield number, tokens[0], tokens[1:]


def control_fields(stim):
    """Reset, soft reset, load and switch-now columns that lead a stimulus line."""
    return [f"{stim[key]:x}" for key in ("rst_n", "soft_rst", "load_active", "switch_now")]


def hex_line(values):
    return " ".join(f"{value:x}" for value in values)


def hex_field(value, width):
    """Two's complement of value in width bits, in hex."""
    return format(value & ((1 << width) - 1), "x")


def sample_hex(sample):
    return f"{sample & 0x3FF:03x}"


def tag_field(tag):
    return (int(tag["active"]) << 4) | (tag["lane"] << 2) | tag["mode"]


def write_lines(path, lines):
    Path(path).write_text("".join(line + "\n" for line in lines))


def write_vectors(out_dir, stim_lines, expect_lines, stem=None):
    """The stimulus and expected files of one test, stim.txt and expect.txt unless a stem is given."""
    out = Path(out_dir)
    out.mkdir(parents=True, exist_ok=True)
    if stem is None:
        names = ("stim.txt", "expect.txt")
    else:
        names = (f"{stem}.stim", f"{stem}.exp")
    write_lines(out / names[0], stim_lines)
    write_lines(out / names[1], expect_lines)
