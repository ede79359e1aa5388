import cocotb

from tb.runner import cases_folder, run_program, seed_from_environment, unsupported_groups


def _program_test(path):
    async def program(dut):
        harness, core = await run_program(dut, path, seed=seed_from_environment())
        assert core.exit_code == 0, f"{path.name} exited with code {core.exit_code}"
        dut._log.info(f"{path.name}: {core.retired} instructions retired, {harness.issued} sent to the "
                      f"block, {harness.env.cycle} cycles")
    return program


def _register_programs():
    folder = cases_folder()
    programs = sorted(folder.glob("*.elf")) if folder.is_dir() else []
    if not programs:
        @cocotb.test(name="programs_built")
        async def programs_built(dut):
            raise AssertionError(f"no test programs found in {folder}; build them first")
        return
    for path in programs:
        missing = unsupported_groups(path)
        if missing:
            print(f"SKIP program {path.stem}: uses {', '.join(missing)}, which the design does not "
                  f"execute yet", flush=True)
        globals()[f"program_{path.stem}"] = cocotb.test(name=f"program_{path.stem}",
                                                        skip=bool(missing))(_program_test(path))


_register_programs()
