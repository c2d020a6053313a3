#!/usr/bin/env python3
"""IP-XACT (IEEE 1685-2014) component of the top level axl_l2c, generated from the sources it
describes: the ports of rtl/top/axl_l2c.sv (read as the signal table check reads them,
lint/signal_table.py), its parameters, the register map that PeakRDL exports from the
SystemRDL source (rtl/regs/axl_l2c_regs.xml, with the 4 KiB window as its range and the read
action of the counter latch added), and the file lists rtl/axl.f and rtl/common/asap7/asap7.f.

Bus interfaces: one AXI4 subordinate interface per subordinate port (present when NumPorts is
larger than its index), one AXI4 manager interface per manager port (present when NumMemPorts
is larger than its index), each mapping the AMBA logical signals onto its slice of the packed
ports; one APB4 subordinate interface with the register map. AWATOP (AMBA 5) and the poison
user signals of the manager ports have no logical signal in the AXI4 bus definition and are
ports only.
Usage: rtl/top/axl_l2c_ipxact.py OUT.xml [REGS.xml]   (make regs-gen writes rtl/top/axl_l2c.xml;
REGS.xml defaults to rtl/regs/axl_l2c_regs.xml)
"""
import os
import re
import sys
import xml.etree.ElementTree as ET

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, 'lint'))
import signal_table  # noqa: E402  (the port reader of the signal table check)

NS = 'http://www.accellera.org/XMLSchema/IPXACT/1685-2014'
X = '{%s}' % NS
ET.register_namespace('ipxact', NS)
ET.register_namespace('xsi', 'http://www.w3.org/2001/XMLSchema-instance')

TOP = 'rtl/top/axl_l2c.sv'
REGS_XML = 'rtl/regs/axl_l2c_regs.xml'
WINDOW = 0x1000
# Parameters of the top level with their defaults (Gateway) and the package constants the port
# widths use.
PARAMS = [('NumPorts', 4), ('PortDataW', 128), ('NumMemPorts', 2), ('MemDataW', 128),
          ('CacheBytes', 1048576), ('NumBanks', 4), ('NumWays', 16), ('NumMshr', 16),
          ('NumWb', 8), ('NumStreams', 16), ('PfBudget', 64), ('NumParts', 8)]
CONSTS = {'IdW': 6, 'MemIdW': 6, 'AddrW': 40, 'UserW': 5, 'AtopW': 6, 'ApbAddrW': 12}
DERIVED = {'PortStrbW': '(PortDataW/8)', 'MemStrbW': '(MemDataW/8)',
           'MemPoisonW': '(MemDataW/64)'}
# AMBA logical signal of each port name stem, per channel.
AXI_SIGNALS = ['awvalid', 'awready', 'awid', 'awaddr', 'awlen', 'awsize', 'awburst', 'awlock',
               'awcache', 'awprot', 'awqos', 'awuser', 'wvalid', 'wready', 'wdata', 'wstrb',
               'wlast', 'bvalid', 'bready', 'bid', 'bresp', 'arvalid', 'arready', 'arid',
               'araddr', 'arlen', 'arsize', 'arburst', 'arlock', 'arcache', 'arprot', 'arqos',
               'aruser', 'rvalid', 'rready', 'rid', 'rdata', 'rresp', 'rlast']
APB_SIGNALS = {'psel_i': 'PSELx', 'penable_i': 'PENABLE', 'pwrite_i': 'PWRITE',
               'paddr_i': 'PADDR', 'pwdata_i': 'PWDATA', 'pstrb_i': 'PSTRB', 'pprot_i': 'PPROT',
               'prdata_o': 'PRDATA', 'pready_o': 'PREADY', 'pslverr_o': 'PSLVERR',
               'pclk_i': 'PCLK', 'presetn_i': 'PRESETn'}


def sub(parent, tag, text=None, **attrs):
    e = ET.SubElement(parent, X + tag, attrs)
    if text is not None:
        e.text = str(text)
    return e


def expr(s):
    """A width expression of the top level in parameter terms."""
    for k, v in CONSTS.items():
        s = re.sub(r'\b%s\b' % k, str(v), s)
    for k, v in DERIVED.items():
        s = re.sub(r'\b%s\b' % k, v, s)
    return s


def width_of(part):
    """The element count of a dimension [part:0]."""
    if part.endswith('-1'):
        return expr(part[:-2])
    return str(int(part) + 1)


def dims(name, d):
    """Packed dimensions of a port as (port count expression or None, element width expression).
    The AXI ports are packed over the ports, outermost; every other port has one dimension."""
    parts = [width_of(p) for p in re.findall(r'\[([^:\]]+):0\]', d)]
    if name.startswith(('s_axi_', 'm_axi_')):
        return parts[0], ('*'.join(parts[1:]) if len(parts) > 1 else '1')
    return None, (parts[0] if parts else '1')


def file_list(path, seen=None):
    files, incs = [], []
    for line in open(os.path.join(ROOT, path), encoding='utf-8'):
        s = line.split('//')[0].strip()
        if not s:
            continue
        if s.startswith('-f '):
            f, i = file_list(s[3:].strip())
            files += f
            incs += i
        elif s.startswith('+incdir+'):
            incs.append(s[len('+incdir+'):])
        else:
            files.append(s)
    return files, incs


def bus_interface(parent, name, bus, mode, maps, present=None, mmap=None):
    bi = sub(parent, 'busInterface')
    sub(bi, 'name', name)
    if present:
        sub(bi, 'isPresent', present)
    sub(bi, 'busType', vendor='amba.com', library='AMBA4', name=bus, version='r0p0_0')
    ats = sub(bi, 'abstractionTypes')
    at = sub(ats, 'abstractionType')
    sub(at, 'abstractionRef', vendor='amba.com', library='AMBA4', name=bus + '_rtl',
        version='r0p0_0')
    pms = sub(at, 'portMaps')
    for logical, physical, rng in maps:
        pm = sub(pms, 'portMap')
        lp = sub(pm, 'logicalPort')
        sub(lp, 'name', logical)
        pp = sub(pm, 'physicalPort')
        sub(pp, 'name', physical)
        if rng:
            ps = sub(pp, 'partSelect')
            r = sub(ps, 'range')
            sub(r, 'left', rng[0])
            sub(r, 'right', rng[1])
    m = sub(bi, mode)
    if mmap:
        sub(m, 'memoryMapRef', memoryMapRef=mmap)
    return bi


def main():
    out = sys.argv[1]
    regs_xml = sys.argv[2] if len(sys.argv) > 2 else os.path.join(ROOT, REGS_XML)
    ports = signal_table.top_ports(os.path.join(ROOT, TOP))
    pdims = {n: dims(n, d) for n, _, d in ports}
    names = [p[0] for p in ports]

    comp = ET.Element(X + 'component')
    comp.set('{http://www.w3.org/2001/XMLSchema-instance}schemaLocation',
             NS + ' ' + NS + '/index.xsd')
    sub(comp, 'vendor', 'axial-l2c')
    sub(comp, 'library', 'l2c')
    sub(comp, 'name', 'axl_l2c')
    sub(comp, 'version', '1.0')
    bis = sub(comp, 'busInterfaces')

    def slice_of(port, idx):
        """Bits of port `port` that belong to port index `idx`."""
        width = pdims[port][1]
        if width == '1':
            return (str(idx), str(idx))
        return ('%d*%s-1' % (idx + 1, width), '%d*%s' % (idx, width))

    for kind, prefix, count, maxn, mode in (('s', 's_axi_', 'NumPorts', 4, 'slave'),
                                            ('m', 'm_axi_', 'NumMemPorts', 2, 'master')):
        for i in range(maxn):
            maps = [('ACLK', 'clk_i', None), ('ARESETn', 'rst_ni', None)]
            for sig in AXI_SIGNALS:
                cand = [n for n in names if n in (prefix + sig + '_i', prefix + sig + '_o')]
                if not cand:
                    continue
                port = cand[0]
                rng = slice_of(port, i)
                maps.append((sig.upper(), port, rng))
            bus_interface(bis, '%s_axi%d' % (kind, i), 'AXI4', mode, maps,
                          present='%s > %d' % (count, i))
    apb_maps = [(APB_SIGNALS[n], n, None) for n in names if n in APB_SIGNALS]
    bus_interface(bis, 'apb', 'APB4', 'slave', apb_maps, mmap='axl_l2c_regs_mmap')

    # Register map from the PeakRDL export.
    regs = ET.parse(regs_xml).getroot()
    mmaps = regs.find(X + 'memoryMaps')
    block = mmaps.find(X + 'memoryMap').find(X + 'addressBlock')
    block.find(X + 'range').text = "'h%x" % WINDOW
    done = 0
    for reg in block.iter(X + 'register'):
        if reg.find(X + 'name').text == 'CNT_LO':
            for fld in reg.findall(X + 'field'):
                acc = fld.find(X + 'access')
                ra = ET.Element(X + 'readAction')
                ra.text = 'modify'
                fld.insert(list(fld).index(acc) + 1, ra)
                done += 1
    if done != 1:
        sys.exit('ERROR: %s: register CNT_LO with one field not found' % REGS_XML)
    comp.append(mmaps)

    # Model: the RTL view and the ports.
    model = sub(comp, 'model')
    views = sub(model, 'views')
    v = sub(views, 'view')
    sub(v, 'name', 'rtl')
    sub(v, 'componentInstantiationRef', 'rtl')
    insts = sub(model, 'instantiations')
    ci = sub(insts, 'componentInstantiation')
    sub(ci, 'name', 'rtl')
    sub(ci, 'language', 'systemverilog')
    sub(ci, 'moduleName', 'axl_l2c')
    mps = sub(ci, 'moduleParameters')
    for n, _ in PARAMS:
        mp = sub(mps, 'moduleParameter', parameterId='mp_' + n, resolve='user',
                 type='int')
        sub(mp, 'name', n)
        sub(mp, 'value', n)
    fsr = sub(ci, 'fileSetRef')
    sub(fsr, 'localName', 'rtl')
    pel = sub(model, 'ports')
    for n, d, dm in ports:
        p = sub(pel, 'port')
        sub(p, 'name', n)
        w = sub(p, 'wire')
        sub(w, 'direction', 'in' if d == 'in' else 'out')
        outer, width = dims(n, dm)
        if width != '1' or outer is not None:
            total = width if outer is None else '%s*%s' % (outer, width)
            vs = sub(w, 'vectors')
            vec = sub(vs, 'vector')
            sub(vec, 'left', '%s-1' % total)
            sub(vec, 'right', '0')

    # File sets.
    fss = sub(comp, 'fileSets')
    for fs_name, flist, extra in (('rtl', 'rtl/axl.f', []),
                                  ('asap7', 'rtl/common/asap7/asap7.f', [])):
        files, incs = file_list(flist)
        fs = sub(fss, 'fileSet')
        sub(fs, 'name', fs_name)
        for inc in incs:
            f = sub(fs, 'file')
            sub(f, 'name', inc)
            sub(f, 'fileType', 'systemVerilogSource')
            sub(f, 'isIncludeFile', 'true')
        for fn in files + extra:
            f = sub(fs, 'file')
            sub(f, 'name', fn)
            sub(f, 'fileType', 'systemVerilogSource')
    fs = sub(fss, 'fileSet')
    sub(fs, 'name', 'sw')
    for fn in sorted(os.listdir(os.path.join(ROOT, 'sw'))):
        f = sub(fs, 'file')
        sub(f, 'name', 'sw/' + fn)
        sub(f, 'fileType', 'cSource')
        if fn.endswith('.h'):
            sub(f, 'isIncludeFile', 'true')

    params = sub(comp, 'parameters')
    for n, val in PARAMS:
        p = sub(params, 'parameter', parameterId=n, resolve='user', type='int')
        sub(p, 'name', n)
        sub(p, 'value', val)

    ET.indent(comp, space='  ')
    body = ET.tostring(comp, encoding='unicode')
    with open(out, 'w', encoding='utf-8') as fh:
        fh.write('<?xml version="1.0" encoding="UTF-8"?>\n')
        fh.write('<!-- Generated from rtl/top/axl_l2c.sv, rtl/regs/axl_l2c_regs.xml and the file '
                 'lists by rtl/top/axl_l2c_ipxact.py (make regs-gen); do not edit. -->\n')
        fh.write(body + '\n')
    print('IP-XACT component: %d ports, %d bus interfaces, register map of %d bytes -> %s'
          % (len(ports), len(bis), WINDOW, out))


if __name__ == '__main__':
    main()
