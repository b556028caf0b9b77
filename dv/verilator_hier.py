"""cocotb Verilator runner for builds that compile the repeated units as hierarchical blocks."""

import sys

import cocotb_tools.runner as cocotb_runner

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


class HierarchicalVerilator(cocotb_runner.Verilator):
    """Stock runner with a three-step build and without its global --public-flat-rw.

    The control file in the sources names the blocks (hier_block) and makes public only
    what the tests read or force.
    """

    make_options = []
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
        build = ["make", "-j", str(self.jobs), "-C", str(self.build_dir), "-f", "Vtop_hier.mk",
                 "hier_build"] + list(self.make_options)
        return [first_pass, mark_parent, build]
