# Cavite-ISL timing constraints, times in picoseconds

set clock_period 1666
set clock_uncertainty 50
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty $clock_uncertainty [get_clocks clk]

# Port budgets of the units
# Each unit port gets a share of the cycle inside its unit, and the rest of the
# cycle, less the uncertainty, is its input or output delay. On every
# connection between two units the two shares add up to no more than the
# period less the uncertainty. A path that runs through a unit from an input
# to an output (a feedthrough) has the sum of both ports' shares less that
# usable cycle. The shares were split from the time that each port needs in
# its synthesized unit (inputs to registers, registers to outputs, the
# feedthroughs). Outputs get 100 ps more for the unit's clock tree, and
# feedthroughs 100 ps more for the buffers at both ports, the driving cell and
# the load. The spare time of each connection is shared evenly.
#
#   register     the port is next to registers inside the unit
#   logic        logic lies between the port and the registers
#   feedthrough  the port lies on a path through the unit
#   pin          the port reaches a chip pin, which keeps 555 ps outside, less
#                60 ps where the reset gates a stream handshake at the top
#   glue         the other side is a top-level register (a reset, strobe,
#                sample or configuration copy), given 150 ps
set port_budgets {
    cvt_cfc {
        acquire_last     { 770 register}
        acquire_start    { 610 register}
        acquired         { 620 register}
        acquiring        { 750 register}
        cfg              {1460 glue}
        enable           {1220 logic}
        hold             {1190 logic}
        m_i              { 380 register}
        m_q              { 370 register}
        m_tag            { 870 register}
        m_transfer       { 710 register}
        m_valid          { 630 register}
        restart          { 930 logic}
        rst              {1460 glue}
        s_i              {1250 logic}
        s_q              {1250 logic}
        s_tag            { 740 register}
        s_valid          { 890 logic}
        transfer_amount  {1180 logic}
        transfer_request { 850 logic}
    }
    cvt_dec {
        ev_decoded    { 650 register}
        ev_hostdrop   { 640 register}
        ev_overflow   { 640 register}
        ev_synfail    { 630 register}
        ev_unconf     { 660 register}
        llr_abort     {1040 logic}
        llr_done      {1060 logic}
        llr_drift     { 740 register}
        llr_et        { 740 register}
        llr_evm_err   { 740 register}
        llr_evm_ref   { 740 register}
        llr_index     { 960 logic}
        llr_max_iter  { 740 register}
        llr_mod       { 740 register}
        llr_stamp     { 740 register}
        llr_start     {1080 logic}
        llr_tset      { 740 register}
        llr_unconf    { 740 register}
        llr_valid     {1060 logic}
        llr_value     { 780 register}
        m_axis_tdata  {1060 pin}
        m_axis_tid    {1060 pin}
        m_axis_tlast  {1060 pin}
        m_axis_tready {1000 pin}
        m_axis_tvalid {1000 feedthrough}
        result_ok     { 710 register}
        result_queued { 760 register}
        result_valid  { 710 register}
        rst           {1460 feedthrough}
        rx_enable     {1220 logic}
    }
    cvt_demap {
        cfg           {1460 glue}
        enable        {1220 feedthrough}
        frame_abort   { 970 logic}
        frame_end     { 950 logic}
        frame_evm_err { 740 register}
        frame_evm_ref { 710 register}
        frame_stamp   { 740 register}
        frame_start   { 970 logic}
        frame_tset    { 740 register}
        llr_abort     { 570 feedthrough}
        llr_done      { 550 feedthrough}
        llr_et        { 860 register}
        llr_evm_err   { 860 register}
        llr_evm_ref   { 860 register}
        llr_index     { 650 register}
        llr_max_iter  { 870 register}
        llr_mod       { 870 register}
        llr_stamp     { 870 register}
        llr_start     { 530 feedthrough}
        llr_tset      { 860 register}
        llr_valid     { 550 feedthrough}
        llr_value     { 820 register}
        rst           {1460 glue}
        sym_i         { 740 register}
        sym_index     { 740 register}
        sym_q         { 740 register}
        sym_valid     { 850 logic}
    }
    cvt_enc {
        m_parity { 870 register}
        m_tag    { 550 register}
        m_valid  { 550 register}
        rst      {1460 feedthrough}
        s_info   { 740 register}
        s_ready  { 590 feedthrough}
        s_tag    { 780 register}
        s_valid  { 970 logic}
    }
    cvt_ffc {
        cfg              {1460 glue}
        coast            {1190 logic}
        enable           {1220 logic}
        hold             { 860 logic}
        m_i              { 870 register}
        m_q              { 870 register}
        m_tag            { 860 register}
        m_valid          { 710 register}
        restart          { 990 logic}
        rst              {1460 glue}
        s_i              {1230 logic}
        s_q              {1240 logic}
        s_tag            { 740 register}
        s_transfer       { 900 logic}
        s_valid          { 980 logic}
        transfer_amount  { 420 register}
        transfer_request { 760 register}
    }
    cvt_fsync {
        acquire_start   {1000 logic}
        cfg             {1460 glue}
        enable          {1220 logic}
        ev_discard      { 600 register}
        ev_frame        { 650 register}
        ev_loss         { 600 register}
        frame_abort     { 640 register}
        frame_boundary  {1400 glue}
        frame_drift     { 860 register}
        frame_end       { 650 register}
        frame_evm_err   { 860 register}
        frame_evm_ref   { 900 register}
        frame_stamp     { 870 register}
        frame_start     { 640 register}
        frame_tset      { 860 register}
        frame_unconf    { 870 register}
        lock_state      { 790 register}
        loops_restart   { 930 logic}
        loops_settled   { 770 register}
        restart_request { 610 register}
        result_ok       { 890 logic}
        result_queued   { 850 logic}
        result_valid    { 900 logic}
        rst             {1460 glue}
        s_frac_i        { 740 register}
        s_frac_q        { 740 register}
        s_i             { 740 register}
        s_q             { 740 register}
        s_tag_i         { 740 register}
        s_tag_q         { 740 register}
        s_valid         { 700 logic}
        signal_present  {1250 logic}
        sym_i           { 860 register}
        sym_index       { 860 register}
        sym_q           { 860 register}
        sym_valid       { 760 register}
        time_now        {1210 logic}
        time_set_event  {1130 logic}
        timing_steady   { 730 register}
    }
    cvt_mod {
        cmp_armed      { 710 register}
        cmp_clear      {1000 feedthrough}
        cmp_fire       { 760 register}
        cmp_late       { 840 feedthrough}
        cmp_load       {1020 feedthrough}
        cmp_value      { 860 register}
        dac_i          {1060 pin}
        dac_q          {1060 pin}
        enable         {1180 feedthrough}
        ev_refused     {1010 feedthrough}
        ev_sent        { 790 feedthrough}
        rst            {1460 feedthrough}
        s_frame_bits   { 500 register}
        s_frame_launch { 510 register}
        s_frame_log2f  { 860 logic}
        s_frame_mod    { 820 logic}
        s_frame_ready  {1030 feedthrough}
        s_frame_valid  { 910 feedthrough}
        set_pending    {1090 feedthrough}
        streaming      { 880 feedthrough}
        strobe         {1460 feedthrough}
        time_now       {1210 register}
        time_set_event {1130 feedthrough}
    }
    cvt_regs {
        cfg                  { 840 register}
        cfg_commit           {1460 glue}
        ev_dec_frame         { 960 logic}
        ev_dec_hostdrop      { 960 logic}
        ev_dec_synfail       { 970 logic}
        ev_rx_frame          { 950 logic}
        ev_rx_loss           { 950 logic}
        ev_rx_overflow       { 960 logic}
        ev_rx_unconfirmed    { 950 logic}
        ev_tx_malformed      { 950 logic}
        ev_tx_refused_count  {1010 logic}
        ev_tx_refused_launch { 590 logic}
        ev_tx_sent           { 820 logic}
        irq                  {1060 pin}
        pps_event            { 750 register}
        pps_time             { 800 register}
        rst                  {1060 feedthrough}
        rx_enable            { 380 register}
        rx_lock_state        { 820 logic}
        s_axil_araddr        {1060 pin}
        s_axil_arprot        {1060 pin}
        s_axil_arready       {1060 feedthrough}
        s_axil_arvalid       {1060 pin}
        s_axil_awaddr        {1060 pin}
        s_axil_awprot        {1060 pin}
        s_axil_awready       {1060 feedthrough}
        s_axil_awvalid       {1060 pin}
        s_axil_bready        {1060 pin}
        s_axil_bresp         {1060 pin}
        s_axil_bvalid        {1060 feedthrough}
        s_axil_rdata         {1060 pin}
        s_axil_rready        {1060 pin}
        s_axil_rresp         {1060 pin}
        s_axil_rvalid        {1060 feedthrough}
        s_axil_wdata         {1060 pin}
        s_axil_wready        {1060 feedthrough}
        s_axil_wstrb         {1060 pin}
        s_axil_wvalid        {1060 pin}
        strobe_error         { 750 register}
        time_now             {1210 logic}
        time_set_event       {1130 register}
        time_set_request     { 790 register}
        time_set_value       { 870 register}
        tx_enable            { 420 register}
        tx_streaming         { 730 logic}
    }
    cvt_rxfe {
        adc_i       {1460 glue}
        adc_q       {1460 glue}
        cfg         {1460 glue}
        enable      {1220 feedthrough}
        m_i         { 360 register}
        m_q         { 360 register}
        m_tag       { 860 register}
        m_valid     { 710 feedthrough}
        rst         {1460 feedthrough}
        signal_step { 610 feedthrough}
        strobe      {1460 glue}
        time_now    {1210 register}
    }
    cvt_tbase {
        cmp_armed    { 900 register}
        cmp_clear    { 610 register}
        cmp_fire     { 850 register}
        cmp_late     { 760 register}
        cmp_load     { 590 logic}
        cmp_value    { 750 register}
        pps_event    { 860 register}
        pps_time     { 800 register}
        rst          {1460 glue}
        set_event    { 480 register}
        set_pending  { 520 register}
        set_request  { 820 logic}
        set_value    { 740 register}
        strobe       {1460 glue}
        strobe_error { 860 register}
        time_now     { 390 register}
    }
    cvt_tim {
        acquire_last { 840 logic}
        acquiring    { 860 logic}
        cfg          {1460 feedthrough}
        enable       {1220 logic}
        m_frac_i     { 860 register}
        m_frac_q     { 860 register}
        m_i          { 860 register}
        m_q          { 860 register}
        m_tag_i      { 860 register}
        m_tag_q      { 860 register}
        m_valid      { 910 logic}
        present      { 350 register}
        restart      { 930 logic}
        rst          {1460 glue}
        s_i          { 730 register}
        s_q          { 740 register}
        s_tag        { 740 register}
        s_valid      { 890 logic}
        settled      { 830 register}
        steady       { 870 feedthrough}
    }
    cvt_txq {
        cfg              { 710 register}
        enc_done_parity  { 740 register}
        enc_done_tag     {1060 logic}
        enc_done_valid   {1060 logic}
        enc_req_info     { 870 register}
        enc_req_ready    {1020 logic}
        enc_req_tag      { 820 register}
        enc_req_valid    { 630 register}
        ev_malformed     { 650 register}
        ev_refused_count { 600 register}
        m_frame_bits     {1100 logic}
        m_frame_launch   {1100 logic}
        m_frame_log2f    { 750 logic}
        m_frame_mod      { 790 logic}
        m_frame_ready    { 580 logic}
        m_frame_valid    { 700 feedthrough}
        rst              {1460 feedthrough}
        s_axis_tdata     {1060 pin}
        s_axis_tlast     {1060 pin}
        s_axis_tready    {1000 feedthrough}
        s_axis_tvalid    {1000 pin}
        time_now         {1210 logic}
        time_set_event   {1130 feedthrough}
        tx_enable        {1180 feedthrough}
    }
}

# Synthesis returns the design as an object and the router as its name
set design [current_design]
if {![dict exists $port_budgets $design] && $design ne "cvt_top"} {
    set design [get_name $design]
}
set usable [expr {$clock_period - $clock_uncertainty}]
set inputs [delete_from_list [all_inputs] [get_ports clk]]

# Ports grouped by name, without the bit
set groups [dict create]
foreach port [concat $inputs [all_outputs]] {
    regsub {\[[0-9]+\]$} [get_full_name $port] {} name
    dict lappend groups $name $port
}

if {[dict exists $port_budgets $design]} {
    foreach name [dict keys [dict get $port_budgets $design]] {
        if {![dict exists $groups $name]} {
            error "budget for $name, which $design does not have"
        }
    }
}

# A design without a table, such as cvt_top or a part synthesized alone for
# the equivalence check, keeps a third of the period outside every port
dict for {name ports} $groups {
    set outside [expr {$clock_period / 3}]
    if {[dict exists $port_budgets $design] && $name ne "pps_async"} {
        if {![dict exists $port_budgets $design $name]} {
            error "no budget for port $name of $design"
        }
        set outside [expr {$usable - [lindex [dict get $port_budgets $design $name] 0]}]
    }
    if {[get_property [lindex $ports 0] direction] eq "input"} {
        set_input_delay -max $outside -clock clk $ports
        set_input_delay -min 0 -clock clk $ports
    } else {
        set_output_delay -max $outside -clock clk $ports
        set_output_delay -min 0 -clock clk $ports
    }
}

# The minimum delays are zero, so an input may change right at the clock edge
# and the receiving unit holds its own registers. A neighbour's output buffer
# drives each input, and each output sees about 100 um of wire with the input
# buffers of a few units (20 fF, at some 0.2 fF/um on the middle layers).
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 20 [all_outputs]

# The 1PPS input is asynchronous and enters through a synchronizer, so no
# path from it has a cycle to meet. Its delays above only keep every port
# constrained.
set pps [get_ports -quiet pps_async]
if {[llength $pps] > 0} {
    set_false_path -from $pps
}
