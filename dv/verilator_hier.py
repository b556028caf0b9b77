"""cocotb Verilator runner for builds that compile the repeated units as hierarchical blocks."""

import os
import pathlib
import re
import subprocess
import sys

import cocotb_tools.runner as cocotb_runner

ROOT = pathlib.Path(__file__).resolve().parents[1]
SOURCE_SUFFIXES = (".sv", ".svh", ".v", ".vlt")

# Verilator reuses a hierarchical block only when the module has no parameters, which is
# why uk_box, uk_ni_tx and uk_ni_rx take the port count from uk_pkg.
ARGUMENTS = [
    "--hierarchical",
    # The parent sees each block as one call from its inputs to its outputs, so paths
    # through several blocks look like loops that the flat model does not have.
    "-Wno-UNOPTFLAT",
]


# Coverage builds count lines, branches and cover points.
COVERAGE_ARGS = ["--coverage-line", "--coverage-user", "+define+UK_COVERAGE"]


def run_counted(command, **options):
    """Runs a command to its end. Returns (exit code, CPU seconds of it and its children)."""
    process = subprocess.Popen(command, **options)
    _, status, usage = os.wait4(process.pid, 0)
    process.returncode = os.waitstatus_to_exitcode(status)
    return process.returncode, usage.ru_utime + usage.ru_stime


class CountedVerilator(cocotb_runner.Verilator):
    """Stock runner that adds up the CPU time (user and system) of the commands it runs.

    The machines are shared, so wall time says little about the cost of a build or a test.
    """

    cpu_seconds = 0.0

    def _build_command(self):
        # Sources are named relative to the build folder, so the file names that Verilator
        # writes into the C++ are the same in a mutant's copy of the tree, and ccache can
        # take the copy's unchanged objects from the build of the original.
        def relative(argument):
            if isinstance(argument, str) and argument.endswith(SOURCE_SUFFIXES):
                path = pathlib.Path(argument)
                if path.is_absolute() and ROOT in path.parents:
                    return os.path.relpath(path, self.build_dir)
            return argument

        return [[relative(argument) for argument in command] for command in super()._build_command()]

    def _execute_cmds(self, cmds, cwd, stdout=None):
        for cmd in cmds:
            self.log.info("Running command %s in directory %s", " ".join(map(str, cmd)), cwd)
            stderr = None if stdout is None else subprocess.STDOUT
            code, seconds = run_counted(cmd, cwd=cwd, env=self.env, stdout=stdout, stderr=stderr)
            self.cpu_seconds += seconds
            if code != 0:
                raise RuntimeError(f"Command failed with return code: {code}")


class HierarchicalVerilator(CountedVerilator):
    """Counted runner with a four-step build and without the stock global --public-flat-rw.

    The control file in the sources names the blocks (hier_block) and makes public only
    what the tests read or force.
    """

    make_options = []
    block_make_options = []
    jobs = 2

    def _build_command(self):
        commands = super()._build_command()
        verilate = [arg for arg in commands[0] if arg != "--public-flat-rw"]
        # The first pass writes the makefiles of the blocks and of the parent and verilates
        # them. The parent's pass then stops at the checker binds of the blocks, because it
        # sees only their ports. Its argument file gets UK_HIER_PARENT, which leaves those
        # binds to the blocks' own passes, and make verilates the parent again and builds.
        # A real error in a block stops the make step as well.
        first_pass = [sys.executable, "-c",
                      "import subprocess, sys; subprocess.call(sys.argv[1:])"] + verilate
        parent_arguments = self.build_dir / "Vtop__hierMkArgs.f"
        mark_parent = [sys.executable, "-c",
                       f"open({str(parent_arguments)!r}, 'a').write('+define+UK_HIER_PARENT\\n')"]
        make = ["make", "-j", str(self.jobs), "-C", str(self.build_dir), "-f", "Vtop_hier.mk"]
        # The block libraries are built first, on their own options, because most of the
        # simulation time is spent in the blocks while the parent is most of the C++.
        blocks = [sys.executable, __file__, str(self.build_dir)] + make + list(
            self.block_make_options or self.make_options)
        build = make + ["hier_build"] + list(self.make_options)
        return [first_pass, mark_parent, blocks, build]


def make_blocks(build_dir, make):
    """Makes the block libraries that Vtop_hier.mk lists in VM_HIER_LIBS."""
    text = (pathlib.Path(build_dir) / "Vtop_hier.mk").read_text()
    listed = re.search(r"^VM_HIER_LIBS := ((?:.*\\\n)*)", text, re.MULTILINE)
    if not listed:
        raise SystemExit(f"no VM_HIER_LIBS in {build_dir}/Vtop_hier.mk")
    libraries = [name for name in listed.group(1).split() if name != "\\"]
    return subprocess.call(make + libraries)


if __name__ == "__main__":
    sys.exit(make_blocks(sys.argv[1], sys.argv[2:]))
