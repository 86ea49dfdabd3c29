# =============================================================================
# blocks.py : per-block settings of the mutant draw and runs
# =============================================================================

import os

# files: the block's RTL list; top and defines: the builds a mutant must pass;
# table and extra: its mutant table and added tests; lists: its test lists,
# unit tests first; recipes: the model script of its top-level tests; runner:
# further options of the test runner for them;
# excluded: files that take no mutant; tests_of: unit of each file (a regular
# expression on the file stem), its unit tests by preference, and the
# top-level test used while no unit test of it is listed
BLOCKS = {
    'tdec': {
        'files':    'rtl/dzg_tdec_files.f',
        'top':      'dzg_tdec',
        'defines':  ('+define+DZG_NW=32', '+define+DZG_NW=8'),
        'table':    'dv/mutants/mutants.csv',
        'extra':    'dv/mutants/extra_tests.csv',
        'lists':    (('unit', 'dv/tests/units.txt'), ('top', 'dv/tests/tests.txt')),
        'recipes':  'dv/tests/recipes.py',
        'runner':   (),
        'excluded': ('dzg_pkg.sv', 'dzg_tdec.sv'),
        'tests_of': [
            (r'dzg_siso.*|dzg_nii_store', 'siso',       ['siso_w1_n32'], 'k6144_it6'),
            (r'dzg_tail',                 'tail',       ['tail'],        'k6144_it1'),
            (r'dzg_ram_1r1w|dzg_ram_sp',  'ram',        ['ram'],         'k6144_it1'),
            (r'dzg_egress.*',             'egress',     ['egress'],      'fillers'),
            (r'dzg_ingress.*',            'ingress',    ['ingress'],     'k40_first'),
            (r'dzg_llrbuf',               'llrbuf',     ['llrbuf'],      'k6144_it1'),
            (r'dzg_regs',                 'regs',       ['regs'],        'regs_reset'),
            (r'dzg_sched',                'sched',      ['sched'],       'iterations'),
            (r'dzg_iterctl',              'iterctl',    ['iterctl'],     'iterations'),
            (r'dzg_qpp.*',                'qpp',        ['qpp'],         'workers'),
            (r'dzg_xbar',                 'xbar',       ['xbar'],        'workers'),
            (r'dzg_extmem',               'extmem',     ['extmem'],      'workers'),
            (r'dzg_reset_sync',           'reset_sync', ['reset_sync'],  'regs_reset'),
            (r'dzg_crc_loop',             'crc_loop',   ['crc_loop_nw32'], 'stop_crc'),
            (r'dzg_hb_delay',             'hb_delay',   ['hb_delay_nw32'], 'crc_k1088'),
        ],
    },
    'ldpc': {
        'files':    'rtl/dzg_ldpc_files.f',
        'top':      'dzg_ldpc',
        'defines':  ('+define+DZG_LDPC_ZMAX=384', '+define+DZG_LDPC_ZMAX=96'),
        'table':    'dv/mutants/ldpc_mutants.csv',
        'extra':    'dv/mutants/ldpc_extra_tests.csv',
        'lists':    (('unit', 'dv/tests/ldpc_units.txt'), ('top', 'dv/tests/ldpc_tests.txt')),
        'recipes':  'dv/tests/ldpc_recipes.py',
        # the top-level tests read Z_MAX where the turbo decoder's read NW
        'runner':   ('--nw', '384'),
        # the turbo decoder's leaves carry its own table's mutants
        'excluded': ('dzg_ldpc_pkg.sv', 'dzg_ldpc.sv', 'dzg_ldpc_graph_table.sv',
                     'dzg_ram_1r1w.sv', 'dzg_ram_sp.sv', 'dzg_reset_sync.sv'),
        'tests_of': [
            (r'dzg_ldpc_shift',           'shift',    ['shift_l12'],      'bg1_z384_m46'),
            (r'dzg_ldpc_cnu.*|dzg_ram_sp_wide', 'cnu', ['cnu_z8_s1'],     'bg1_z384_m46'),
            (r'dzg_ldpc_graph',           'graph',    ['graph'],          'sets'),
            (r'dzg_ldpc_ctrl.*',          'ctrl',     ['ctrl_basic'],     'early_stop'),
            (r'dzg_ldpc_appmem',          'appmem',   [],                 'overlap'),
            (r'dzg_ldpc_ingress.*',       'ingress',  [],                 'bad_headers'),
            (r'dzg_ldpc_egress.*',        'egress',   [],                 'max_filler'),
            (r'dzg_ldpc_regs',            'regs',     [],                 'regs_access'),
        ],
    },
    'polar': {
        'files':    'rtl/dzg_polar_files.f',
        'top':      'dzg_polar',
        'defines':  ('+define+DZG_POLAR_LMAX=8', '+define+DZG_POLAR_LMAX=4'),
        'table':    'dv/mutants/polar_mutants.csv',
        'extra':    'dv/mutants/polar_extra_tests.csv',
        'lists':    (('unit', 'dv/tests/polar_units.txt'), ('top', 'dv/tests/polar_tests.txt')),
        'recipes':  'dv/tests/polar_recipes.py',
        # the top-level tests read L_MAX where the turbo decoder's read NW
        'runner':   ('--nw', '8'),
        # the generated table carries no mutant, and the shared leaves carry
        # the other tables' mutants
        'excluded': ('dzg_polar_pkg.sv', 'dzg_polar.sv', 'dzg_polar_table.sv',
                     'dzg_ram_sp.sv', 'dzg_reset_sync.sv'),
        'tests_of': [
            (r'dzg_polar_ingress.*|dzg_polar_chmem', 'ingress', ['ingress_all_s1'], 'code_edges'),
            (r'dzg_polar_construct.*',  'construct', ['construct_n10_s1'], 'rate_modes'),
            (r'dzg_polar_sched',        'sched',     ['sched_mixed_s1'],   'rate_modes'),
            (r'dzg_polar_pe.*',         'pe',        [],                   'a501_e1024_l8'),
            (r'dzg_polar_list.*|dzg_polar_psum', 'list', ['list_l8_mixed'], 'lists'),
            (r'dzg_polar_egress.*|dzg_polar_tb_ram|dzg_beat_packer', 'egress', ['egress_s1'], 'held_results'),
            (r'dzg_polar_regs|dzg_axil_slave', 'regs', ['regs_s1'], 'regs_access'),
        ],
    },
}


def rtl_sources(root, block):
    # RTL files of a block's list, in list order, paths from the repository
    files = []
    with open(os.path.join(root, BLOCKS[block]['files'])) as handle:
        for line in handle:
            line = line.strip()
            if line and not line.startswith(('//', '#', '+', '-')):
                files.append(line)
    return files
