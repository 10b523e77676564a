	.file	"mrc_model.c"
	.text
	.type	isqrt64, @function
isqrt64:
.LFB30:
	.cfi_startproc
	movq	%rdi, %rax
	shrq	$62, %rax
	jne	.L8
	movabsq	$4611686018427387904, %rdx
.L3:
	shrq	$2, %rdx
	cmpq	%rdx, %rdi
	jb	.L3
	testq	%rdx, %rdx
	je	.L12
.L2:
	movl	$0, %eax
	jmp	.L7
.L8:
	movabsq	$4611686018427387904, %rdx
	jmp	.L2
.L5:
	shrq	%rax
.L6:
	shrq	$2, %rdx
	je	.L13
.L7:
	leaq	(%rax,%rdx), %rcx
	cmpq	%rcx, %rdi
	jb	.L5
	subq	%rcx, %rdi
	shrq	%rax
	addq	%rdx, %rax
	jmp	.L6
.L13:
	ret
.L12:
	movq	%rdx, %rax
	ret
	.cfi_endproc
.LFE30:
	.size	isqrt64, .-isqrt64
	.type	strobe_mask, @function
strobe_mask:
.LFB31:
	.cfi_startproc
	movl	$0, %eax
	movl	$0, %edx
	movl	$255, %esi
	jmp	.L16
.L15:
	addl	$1, %eax
	cmpl	$4, %eax
	je	.L18
.L16:
	btl	%eax, %edi
	jnc	.L15
	leal	0(,%rax,8), %ecx
	movl	%esi, %r8d
	sall	%cl, %r8d
	orl	%r8d, %edx
	jmp	.L15
.L18:
	movl	%edx, %eax
	ret
	.cfi_endproc
.LFE31:
	.size	strobe_mask, .-strobe_mask
	.type	merge_write, @function
merge_write:
.LFB32:
	.cfi_startproc
	pushq	%r12
	.cfi_def_cfa_offset 16
	.cfi_offset 12, -16
	pushq	%rbp
	.cfi_def_cfa_offset 24
	.cfi_offset 6, -24
	pushq	%rbx
	.cfi_def_cfa_offset 32
	.cfi_offset 3, -32
	movl	%edi, %ebp
	movl	%esi, %ebx
	movl	%edx, %edi
	movl	%ecx, %r12d
	call	strobe_mask
	xorl	%ebp, %ebx
	andl	%ebx, %eax
	xorl	%ebp, %eax
	andl	%r12d, %eax
	popq	%rbx
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE32:
	.size	merge_write, .-merge_write
	.type	level_of_position, @function
level_of_position:
.LFB38:
	.cfi_startproc
	cmpl	$2, %edi
	je	.L22
	ja	.L23
	movl	%edi, %eax
	testl	%edi, %edi
	je	.L31
	andl	$1, %esi
	leaq	g2.5(%rip), %rax
	movzbl	(%rax,%rsi), %eax
	ret
.L31:
	ret
.L23:
	cmpl	$3, %edi
	jne	.L32
	andl	$7, %esi
	leaq	g8.3(%rip), %rax
	movzbl	(%rax,%rsi), %eax
	ret
.L22:
	andl	$3, %esi
	leaq	g4.4(%rip), %rax
	movzbl	(%rax,%rsi), %eax
	ret
.L32:
	andl	$15, %esi
	leaq	g16.2(%rip), %rax
	movzbl	(%rax,%rsi), %eax
	ret
	.cfi_endproc
.LFE38:
	.size	level_of_position, .-level_of_position
	.type	watch_update, @function
watch_update:
.LFB42:
	.cfi_startproc
	movq	%rdi, %rax
	movl	%edx, %edi
	xorl	(%rax), %edi
	movl	%ecx, %r8d
	xorl	4(%rax), %r8d
	orl	%r8d, %edi
	movl	%edx, (%rax)
	movl	%ecx, 4(%rax)
	andl	8(%rax), %edi
	je	.L33
	movl	208(%rax), %edx
	movslq	%edx, %rcx
	movq	%rsi, 16(%rax,%rcx,8)
	movl	%edi, 144(%rax,%rcx,4)
	addl	$1, %edx
	movl	%edx, %ecx
	sarl	$31, %ecx
	shrl	$28, %ecx
	addl	%ecx, %edx
	andl	$15, %edx
	subl	%ecx, %edx
	movl	%edx, 208(%rax)
	movl	212(%rax), %edx
	cmpl	$15, %edx
	jg	.L33
	addl	$1, %edx
	movl	%edx, 212(%rax)
.L33:
	ret
	.cfi_endproc
.LFE42:
	.size	watch_update, .-watch_update
	.type	watch_unsettled, @function
watch_unsettled:
.LFB43:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movl	212(%rdi), %ebx
	testl	%ebx, %ebx
	jle	.L41
	movslq	%ebx, %r9
	salq	$2, %r9
	movl	$0, %edx
	movq	$-1, %rcx
	movl	$0, %r10d
	leaq	-7(%rsi), %r11
	jmp	.L39
.L37:
	cmpq	%rax, %rcx
	movq	%rax, %r8
	cmovle	%rcx, %r8
	cmpq	$-1, %rcx
	cmovne	%r8, %rax
	movq	%rax, %rcx
	addq	$4, %rdx
	cmpq	%r9, %rdx
	je	.L36
.L39:
	movq	16(%rdi,%rdx,2), %rax
	cmpq	%rax, %r11
	jg	.L37
	orl	144(%rdi,%rdx), %r10d
	jmp	.L37
.L41:
	movq	$-1, %rcx
	movl	$0, %r10d
.L36:
	cmpl	$16, %ebx
	je	.L45
.L35:
	movl	%r10d, %eax
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 8
	ret
.L45:
	.cfi_restore_state
	subq	$7, %rsi
	cmpq	%rcx, %rsi
	jg	.L35
	movl	8(%rdi), %r10d
	jmp	.L35
	.cfi_endproc
.LFE43:
	.size	watch_unsettled, .-watch_unsettled
	.type	find_frame, @function
find_frame:
.LFB44:
	.cfi_startproc
	leaq	4032(%rdi), %rax
	movl	$0, %edx
	jmp	.L49
.L47:
	addl	$1, %edx
	addq	$136, %rax
	cmpl	$4, %edx
	je	.L51
.L49:
	cmpl	$0, (%rax)
	je	.L47
	cmpq	%rsi, 8(%rax)
	jne	.L47
	movslq	%edx, %rdx
	movq	%rdx, %rax
	salq	$4, %rax
	addq	%rdx, %rax
	leaq	4032(%rdi,%rax,8), %rax
	ret
.L51:
	movl	$0, %eax
	ret
	.cfi_endproc
.LFE44:
	.size	find_frame, .-find_frame
	.type	stream_words, @function
stream_words:
.LFB45:
	.cfi_startproc
	pushq	%r14
	.cfi_def_cfa_offset 16
	.cfi_offset 14, -16
	pushq	%r13
	.cfi_def_cfa_offset 24
	.cfi_offset 13, -24
	pushq	%r12
	.cfi_def_cfa_offset 32
	.cfi_offset 12, -32
	pushq	%rbp
	.cfi_def_cfa_offset 40
	.cfi_offset 6, -40
	pushq	%rbx
	.cfi_def_cfa_offset 48
	.cfi_offset 3, -48
	movq	%rdi, %rbx
	movq	%rsi, %r13
	movq	%rdx, %rbp
	movq	%rcx, %r12
	movl	(%rdi), %r14d
	cmpl	$2, %r14d
	je	.L63
	movl	24(%rdi), %eax
	sall	$4, %eax
	andl	$112, %eax
	orl	%r14d, %eax
	movl	%eax, (%rdx)
	movl	$65535, (%rcx)
	movl	$0, %edx
.L58:
	cmpl	$0, 4720(%rbx)
	setne	%al
	movzbl	%al, %eax
	sall	$2, %eax
	orl	32(%rbx), %eax
	movl	%eax, 4(%rbp)
	cmpq	%r13, 4744(%rbx)
	setle	%al
	movzbl	%al, %eax
	leal	-5(,%rax,4), %eax
	movl	%eax, 4(%r12)
	movl	4832(%rbx), %eax
	movl	%eax, 8(%rbp)
	movl	$0, %eax
	cmpq	%r13, 4840(%rbx)
	jg	.L55
	cmpl	$1, 4848(%rbx)
	sbbl	%eax, %eax
.L55:
	movl	%eax, 8(%r12)
	movq	4576(%rbx), %rax
	movl	%eax, 12(%rbp)
	movq	4584(%rbx), %rax
	movl	%eax, 32(%rbp)
	testq	%rdx, %rdx
	je	.L56
	movq	40(%rdx), %rax
	movl	%eax, 20(%rbp)
	movq	48(%rdx), %rax
	movl	%eax, 24(%rbp)
	movl	72(%rdx), %eax
	andl	$262143, %eax
.L57:
	movl	%eax, 28(%rbp)
	cmpl	$2, %r14d
	sete	%al
	movzbl	%al, %eax
	negl	%eax
	movl	%eax, 12(%r12)
	movl	%eax, 32(%r12)
	movl	%eax, 20(%r12)
	movl	%eax, 24(%r12)
	movl	%eax, 28(%r12)
	movl	4624(%rbx), %eax
	movl	%eax, 16(%rbp)
	movl	4628(%rbx), %eax
	notl	%eax
	movl	%eax, 16(%r12)
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 40
	popq	%rbp
	.cfi_def_cfa_offset 32
	popq	%r12
	.cfi_def_cfa_offset 24
	popq	%r13
	.cfi_def_cfa_offset 16
	popq	%r14
	.cfi_def_cfa_offset 8
	ret
.L63:
	.cfi_restore_state
	movq	176(%rdi), %rsi
	call	find_frame
	movq	%rax, %rdx
	movl	24(%rbx), %eax
	sall	$4, %eax
	andl	$112, %eax
	orl	$2, %eax
	movl	%eax, 0(%rbp)
	movl	$-1, (%r12)
	movl	176(%rbx), %eax
	sall	$16, %eax
	orl	%eax, 0(%rbp)
	jmp	.L58
.L56:
	movl	$0, 20(%rbp)
	movl	$0, 24(%rbp)
	movl	$0, %eax
	jmp	.L57
	.cfi_endproc
.LFE45:
	.size	stream_words, .-stream_words
	.type	refresh, @function
refresh:
.LFB48:
	.cfi_startproc
	pushq	%r13
	.cfi_def_cfa_offset 16
	.cfi_offset 13, -16
	pushq	%r12
	.cfi_def_cfa_offset 24
	.cfi_offset 12, -24
	pushq	%rbp
	.cfi_def_cfa_offset 32
	.cfi_offset 6, -32
	pushq	%rbx
	.cfi_def_cfa_offset 40
	.cfi_offset 3, -40
	subq	$136, %rsp
	.cfi_def_cfa_offset 176
	movq	%rdi, %r12
	movq	%rsi, %rbp
	leaq	32(%rsp), %rcx
	leaq	80(%rsp), %rdx
	call	stream_words
	addq	$4856, %r12
	movl	$0, %ebx
.L65:
	movl	32(%rsp,%rbx), %ecx
	movl	80(%rsp,%rbx), %edx
	movq	%rbp, %rsi
	movq	%r12, %rdi
	call	watch_update
	addq	$216, %r12
	addq	$4, %rbx
	cmpq	$36, %rbx
	jne	.L65
	movl	$0, 8(%rsp)
	movl	$0, 20(%rsp)
	movl	$0, 12(%rsp)
	movl	$0, 24(%rsp)
	movl	$0, 16(%rsp)
	movl	$0, 28(%rsp)
	movl	4+model(%rip), %eax
	testl	%eax, %eax
	jle	.L75
	leaq	4824+model(%rip), %rdx
	movl	$0, %r9d
	movl	$0, %ebx
	movl	$0, %ecx
	movl	$1, %r8d
	leaq	20(%rsp), %r11
	movl	$3, %r12d
	leaq	8(%rsp), %r10
	jmp	.L70
.L84:
	cmpl	$31, %ecx
	setg	%dil
	movl	$1, %r13d
	sall	%cl, %r13d
	jmp	.L74
.L75:
	movl	$0, %r9d
	movl	$0, %ebx
.L66:
	cmpl	$63, %eax
	jg	.L71
	leaq	8(%rsp), %rsi
	movl	$1, %edi
.L72:
	cmpl	$31, %eax
	setg	%dl
	movzbl	%dl, %edx
	movl	%edi, %r10d
	movl	%eax, %ecx
	sall	%cl, %r10d
	orl	%r10d, (%rsi,%rdx,4)
	addl	$1, %eax
	cmpl	$64, %eax
	jne	.L72
.L71:
	movl	%ebx, 28(%rsp)
	testl	%r9d, %r9d
	sete	%al
	movzbl	%al, %eax
	orl	%ebx, %eax
	movl	%eax, 16(%rsp)
	leaq	935672+model(%rip), %r12
	movl	$0, %ebx
.L73:
	movl	8(%rsp,%rbx), %ecx
	movl	20(%rsp,%rbx), %edx
	movq	%rbp, %rsi
	movq	%r12, %rdi
	call	watch_update
	addq	$216, %r12
	addq	$4, %rbx
	cmpq	$12, %rbx
	jne	.L73
	addq	$136, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 40
	popq	%rbx
	.cfi_def_cfa_offset 32
	popq	%rbp
	.cfi_def_cfa_offset 24
	popq	%r12
	.cfi_def_cfa_offset 16
	popq	%r13
	.cfi_def_cfa_offset 8
	ret
.L67:
	.cfi_restore_state
	cmpl	$31, %ecx
	setg	%dil
	movl	%r8d, %r13d
	sall	%cl, %r13d
	cmpl	$31, %ecx
	setg	%sil
	movzbl	%sil, %esi
	orl	%r13d, (%r11,%rsi,4)
	movl	%r12d, %esi
.L74:
	movzbl	%dil, %edi
	orl	%r13d, (%r10,%rdi,4)
	cmpl	$3, %esi
	jne	.L68
	movl	%r8d, %ebx
.L69:
	addl	$1, %ecx
	addq	$14488, %rdx
	cmpl	%eax, %ecx
	je	.L66
.L70:
	movl	4(%rdx), %esi
	movl	8(%rdx), %edi
	movl	%esi, %r13d
	andl	%edi, %r13d
	andl	(%rdx), %edi
	notl	%esi
	testl	%esi, %edi
	jne	.L67
	testl	%r13d, %r13d
	sete	%sil
	movzbl	%sil, %esi
	addl	%esi, %esi
	jne	.L84
.L68:
	testl	%esi, %esi
	cmove	%r8d, %r9d
	jmp	.L69
	.cfi_endproc
.LFE48:
	.size	refresh, .-refresh
	.type	decode_shadow, @function
decode_shadow:
.LFB51:
	.cfi_startproc
	pushq	%r13
	.cfi_def_cfa_offset 16
	.cfi_offset 13, -16
	pushq	%r12
	.cfi_def_cfa_offset 24
	.cfi_offset 12, -24
	pushq	%rbp
	.cfi_def_cfa_offset 32
	.cfi_offset 6, -32
	pushq	%rbx
	.cfi_def_cfa_offset 40
	.cfi_offset 3, -40
	movq	%rdi, %rax
	movl	(%rsi), %edx
	movl	4(%rsi), %ecx
	movl	8(%rsi), %ebx
	movl	12(%rsi), %r11d
	movl	16(%rsi), %r10d
	movl	20(%rsi), %r9d
	movl	24(%rsi), %r8d
	movl	28(%rsi), %edi
	movl	32(%rsi), %esi
	movl	%edx, %ebp
	shrl	$16, %ebp
	andl	$63, %ebp
	movl	$51, %r12d
	cmpl	%r12d, %ebp
	cmova	%r12d, %ebp
	movl	%edx, %r12d
	andl	$3, %r12d
	movl	%r12d, (%rax)
	movl	%edx, %r12d
	shrl	$2, %r12d
	andl	$3, %r12d
	movl	%r12d, 4(%rax)
	movl	%edx, %r12d
	shrl	$4, %r12d
	andl	$7, %r12d
	movl	$4, %r13d
	cmpl	%r13d, %r12d
	cmova	%r13d, %r12d
	movl	%r12d, 8(%rax)
	movl	%edx, %r12d
	shrl	$8, %r12d
	andl	$63, %r12d
	cmpl	%ebp, %r12d
	cmova	%ebp, %r12d
	movl	%r12d, 12(%rax)
	movl	%ebp, 16(%rax)
	shrl	$24, %edx
	andl	$15, %edx
	movl	%edx, 20(%rax)
	movl	%ecx, %edx
	andl	$262143, %edx
	movl	$1, %ebp
	cmove	%ebp, %edx
	movl	%edx, 24(%rax)
	shrl	$24, %ecx
	movl	%ecx, %edx
	andl	$63, %edx
	movl	$1, %ecx
	cmove	%ecx, %edx
	movl	%edx, 28(%rax)
	movl	%ebx, 32(%rax)
	movl	%r11d, 36(%rax)
	movl	%r10d, 40(%rax)
	movl	%r9d, 44(%rax)
	movl	%r8d, 48(%rax)
	movl	%edi, 52(%rax)
	movl	%esi, 56(%rax)
	popq	%rbx
	.cfi_def_cfa_offset 32
	popq	%rbp
	.cfi_def_cfa_offset 24
	popq	%r12
	.cfi_def_cfa_offset 16
	popq	%r13
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE51:
	.size	decode_shadow, .-decode_shadow
	.type	floor_div, @function
floor_div:
.LFB88:
	.cfi_startproc
	movq	%rdi, %rax
	cqto
	idivq	%rsi
	movq	%rax, %rcx
	testq	%rdx, %rdx
	je	.L87
	subq	$1, %rax
	xorq	%rsi, %rdi
	cmovs	%rax, %rcx
.L87:
	movq	%rcx, %rax
	ret
	.cfi_endproc
.LFE88:
	.size	floor_div, .-floor_div
	.type	fit_entries, @function
fit_entries:
.LFB92:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$16, %rsp
	.cfi_def_cfa_offset 72
	movl	600(%rdi), %r15d
	testl	%r15d, %r15d
	jle	.L89
	movq	%rdi, %r14
	movq	%rsi, %rbp
	movl	$0, %r12d
.L91:
	movl	%r12d, %eax
	addl	604(%r14), %eax
	subl	%r15d, %eax
	addl	$32, %eax
	cltd
	shrl	$28, %edx
	leal	(%rax,%rdx), %ebx
	andl	$15, %ebx
	subl	%edx, %ebx
	movslq	%ebx, %rbx
	salq	$5, %rbx
	addq	%r14, %rbx
	movl	112(%rbx), %edi
	salq	$8, %rdi
	call	isqrt64
	movq	%rax, (%rsp)
	movl	108(%rbx), %edi
	salq	$8, %rdi
	call	isqrt64
	movq	%rax, 8(%rsp)
	movl	104(%rbx), %eax
	movl	$64, %r13d
	subq	%rax, %r13
	movl	$96, %esi
	movq	%r13, %rdi
	call	floor_div
	movq	%rax, %rsi
	leaq	0(,%rax,4), %rax
	movq	%rsi, %rcx
	subq	%rax, %rcx
	salq	$5, %rcx
	addq	%r13, %rcx
	salq	$3, %rcx
	movabsq	$6148914691236517206, %rax
	imulq	%rcx
	sarq	$63, %rcx
	subq	%rcx, %rdx
	leaq	model(%rip), %rdi
	movl	938372(%rdi,%rdx,4), %edx
	movl	100(%rbx), %edi
	movq	%rdi, 0(%rbp)
	movl	$5, %ecx
	subl	%esi, %ecx
	movq	(%rsp), %rax
	imulq	%rdx, %rax
	sarq	%cl, %rax
	movq	%rax, 8(%rbp)
	movq	8(%rsp), %rax
	imulq	%rdx, %rax
	sarq	%cl, %rax
	movq	%rax, 16(%rbp)
	addl	$1, %r12d
	addq	$24, %rbp
	cmpl	%r12d, %r15d
	jne	.L91
.L89:
	movl	%r15d, %eax
	addq	$16, %rsp
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE92:
	.size	fit_entries, .-fit_entries
	.type	live_entry, @function
live_entry:
.LFB118:
	.cfi_startproc
	movl	%esi, %ecx
	movslq	%esi, %rsi
	movslq	%edi, %rax
	salq	$9, %rax
	leaq	231868(%rsi,%rax), %rsi
	leaq	model(%rip), %rax
	movl	8(%rax,%rsi,4), %esi
	testl	%esi, %esi
	js	.L94
	movslq	%edi, %rdi
	movslq	%esi, %r8
	leaq	0(,%r8,8), %rax
	subq	%r8, %rax
	salq	$4, %rax
	addq	927432+model(%rip), %rax
	leaq	model(%rip), %r8
	movq	104(%rax), %rax
	cmpq	%rax, 927448(%r8,%rdi,8)
	jg	.L96
.L94:
	movl	%esi, %eax
	ret
.L96:
	movslq	%ecx, %rcx
	movq	%rdi, %rdx
	salq	$9, %rdx
	leaq	231868(%rcx,%rdx), %rdx
	movl	$-1, 8(%r8,%rdx,4)
	movl	$-1, %esi
	jmp	.L94
	.cfi_endproc
.LFE118:
	.size	live_entry, .-live_entry
	.type	read_watched, @function
read_watched:
.LFB125:
	.cfi_startproc
	pushq	%r14
	.cfi_def_cfa_offset 16
	.cfi_offset 14, -16
	pushq	%r13
	.cfi_def_cfa_offset 24
	.cfi_offset 13, -24
	pushq	%r12
	.cfi_def_cfa_offset 32
	.cfi_offset 12, -32
	pushq	%rbp
	.cfi_def_cfa_offset 40
	.cfi_offset 6, -40
	pushq	%rbx
	.cfi_def_cfa_offset 48
	.cfi_offset 3, -48
	subq	$96, %rsp
	.cfi_def_cfa_offset 144
	movq	%rdi, %r13
	movl	%esi, %ebx
	movq	%rdx, %r12
	movq	%rcx, %r14
	movq	%r8, %rbp
	movq	%rsp, %rcx
	leaq	48(%rsp), %rdx
	movq	%r12, %rsi
	call	stream_words
	movslq	%ebx, %rdx
	movl	48(%rsp,%rdx,4), %eax
	movl	%eax, (%r14)
	movl	(%rsp,%rdx,4), %ebx
	leaq	(%rdx,%rdx,2), %rax
	leaq	(%rax,%rax,8), %rax
	leaq	4856(%r13,%rax,8), %rdi
	movq	%r12, %rsi
	call	watch_unsettled
	notl	%eax
	andl	%ebx, %eax
	movl	%eax, 0(%rbp)
	addq	$96, %rsp
	.cfi_def_cfa_offset 48
	popq	%rbx
	.cfi_def_cfa_offset 40
	popq	%rbp
	.cfi_def_cfa_offset 32
	popq	%r12
	.cfi_def_cfa_offset 24
	popq	%r13
	.cfi_def_cfa_offset 16
	popq	%r14
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE125:
	.size	read_watched, .-read_watched
	.section	.rodata.str1.1,"aMS",@progbits,1
.LC0:
	.string	"mrcm error: "
	.text
	.type	fault, @function
fault:
.LFB34:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$216, %rsp
	.cfi_def_cfa_offset 240
	movq	%rdi, %rbp
	movq	%rsi, 40(%rsp)
	movq	%rdx, 48(%rsp)
	movq	%rcx, 56(%rsp)
	movq	%r8, 64(%rsp)
	movq	%r9, 72(%rsp)
	testb	%al, %al
	je	.L101
	movaps	%xmm0, 80(%rsp)
	movaps	%xmm1, 96(%rsp)
	movaps	%xmm2, 112(%rsp)
	movaps	%xmm3, 128(%rsp)
	movaps	%xmm4, 144(%rsp)
	movaps	%xmm5, 160(%rsp)
	movaps	%xmm6, 176(%rsp)
	movaps	%xmm7, 192(%rsp)
.L101:
	addl	$1, 936320+model(%rip)
	movq	stderr@GOTPCREL(%rip), %rbx
	movq	(%rbx), %rcx
	movl	$12, %edx
	movl	$1, %esi
	leaq	.LC0(%rip), %rdi
	call	fwrite@PLT
	movl	$8, 8(%rsp)
	movl	$48, 12(%rsp)
	leaq	240(%rsp), %rax
	movq	%rax, 16(%rsp)
	leaq	32(%rsp), %rax
	movq	%rax, 24(%rsp)
	leaq	8(%rsp), %rdx
	movq	(%rbx), %rdi
	movq	%rbp, %rsi
	call	vfprintf@PLT
	movq	(%rbx), %rsi
	movl	$10, %edi
	call	fputc@PLT
	addq	$216, %rsp
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE34:
	.size	fault, .-fault
	.type	watch_reset, @function
watch_reset:
.LFB41:
	.cfi_startproc
	movq	%rdi, %r8
	movl	%esi, %r9d
	movl	%edx, %esi
	movl	%ecx, %edx
	movq	$0, 12(%rdi)
	movq	$0, 208(%rdi)
	leaq	20(%rdi), %rdi
	andq	$-8, %rdi
	movl	%r8d, %eax
	subl	%edi, %eax
	leal	216(%rax), %ecx
	shrl	$3, %ecx
	movl	%ecx, %ecx
	movl	$0, %eax
	rep stosq
	movl	%r9d, (%r8)
	movl	%esi, 4(%r8)
	movl	%edx, 8(%r8)
	ret
	.cfi_endproc
.LFE41:
	.size	watch_reset, .-watch_reset
	.type	log2_fixed, @function
log2_fixed:
.LFB37:
	.cfi_startproc
	bsrq	%rdi, %rdx
	xorq	$63, %rdx
	movl	$63, %eax
	subl	%edx, %eax
	cmpl	$7, %eax
	jg	.L105
	leal	-55(%rdx), %ecx
	salq	%cl, %rdi
	movzbl	%dil, %edi
.L106:
	cltq
	salq	$12, %rax
	movl	%edi, %edi
	leaq	model(%rip), %rdx
	movl	937348(%rdx,%rdi,4), %edx
	addq	%rdx, %rax
	ret
.L105:
	movl	$55, %ecx
	subl	%edx, %ecx
	shrq	%cl, %rdi
	movzbl	%dil, %edi
	jmp	.L106
	.cfi_endproc
.LFE37:
	.size	log2_fixed, .-log2_fixed
	.type	twin_points, @function
twin_points:
.LFB52:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$8, %rsp
	.cfi_def_cfa_offset 64
	movl	600(%rdi), %r15d
	testl	%r15d, %r15d
	jle	.L107
	movq	%rdi, %r13
	movq	%rsi, %rbp
	movl	$0, %r12d
.L123:
	movl	%r12d, %ebx
	addl	604(%r13), %ebx
	subl	%r15d, %ebx
	addl	$16, %ebx
	movl	%ebx, %eax
	sarl	$31, %eax
	shrl	$28, %eax
	addl	%eax, %ebx
	andl	$15, %ebx
	subl	%eax, %ebx
	movq	%rbp, %r14
	movslq	%ebx, %rax
	salq	$5, %rax
	movl	100(%r13,%rax), %eax
	pxor	%xmm0, %xmm0
	cvtsi2sdq	%rax, %xmm0
	mulsd	.LC1(%rip), %xmm0
	movsd	%xmm0, 0(%rbp)
	movslq	%ebx, %rbx
	salq	$5, %rbx
	addq	%r13, %rbx
	movl	104(%rbx), %eax
	pxor	%xmm1, %xmm1
	cvtsi2sdq	%rax, %xmm1
	mulsd	.LC1(%rip), %xmm1
	subsd	.LC2(%rip), %xmm1
	divsd	.LC3(%rip), %xmm1
	movsd	.LC4(%rip), %xmm0
	call	pow@PLT
	movsd	%xmm0, 8(%rbp)
	movl	108(%rbx), %eax
	pxor	%xmm0, %xmm0
	cvtsi2sdq	%rax, %xmm0
	mulsd	.LC1(%rip), %xmm0
	pxor	%xmm2, %xmm2
	ucomisd	%xmm0, %xmm2
	ja	.L127
	sqrtsd	%xmm0, %xmm0
.L117:
	movsd	%xmm0, 16(%r14)
	movl	112(%rbx), %eax
	pxor	%xmm0, %xmm0
	cvtsi2sdq	%rax, %xmm0
	mulsd	.LC1(%rip), %xmm0
	pxor	%xmm3, %xmm3
	ucomisd	%xmm0, %xmm3
	ja	.L128
	sqrtsd	%xmm0, %xmm0
.L122:
	movsd	%xmm0, 24(%r14)
	addl	$1, %r12d
	addq	$32, %rbp
	cmpl	%r12d, %r15d
	jne	.L123
.L107:
	movl	%r15d, %eax
	addq	$8, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
.L127:
	.cfi_restore_state
	call	sqrt@PLT
	jmp	.L117
.L128:
	call	sqrt@PLT
	jmp	.L122
	.cfi_endproc
.LFE52:
	.size	twin_points, .-twin_points
	.type	twin_fit_xi, @function
twin_fit_xi:
.LFB53:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$56, %rsp
	.cfi_def_cfa_offset 112
	movl	%esi, %r15d
	movsd	%xmm0, 40(%rsp)
	movq	%rdx, %r14
	movq	%rcx, %rbp
	testl	%esi, %esi
	jle	.L138
	movq	%rdi, %rbx
	movslq	%esi, %rax
	salq	$5, %rax
	leaq	(%rdi,%rax), %r13
	movq	$0x000000000, 16(%rsp)
	movq	$0x000000000, 32(%rsp)
	movq	$0x000000000, 8(%rsp)
	movq	$0x000000000, 24(%rsp)
.L135:
	movq	%rbx, %r12
	movsd	40(%rsp), %xmm0
	mulsd	24(%rbx), %xmm0
	addsd	16(%rbx), %xmm0
	divsd	8(%rbx), %xmm0
	pxor	%xmm6, %xmm6
	ucomisd	%xmm0, %xmm6
	ja	.L143
	sqrtsd	%xmm0, %xmm0
.L134:
	movsd	(%r12), %xmm1
	movsd	24(%rsp), %xmm4
	addsd	%xmm1, %xmm4
	movsd	%xmm4, 24(%rsp)
	movsd	8(%rsp), %xmm5
	addsd	%xmm0, %xmm5
	movsd	%xmm5, 8(%rsp)
	mulsd	%xmm0, %xmm1
	addsd	32(%rsp), %xmm1
	movsd	%xmm1, 32(%rsp)
	mulsd	%xmm0, %xmm0
	addsd	16(%rsp), %xmm0
	movsd	%xmm0, 16(%rsp)
	addq	$32, %rbx
	cmpq	%r13, %rbx
	jne	.L135
.L131:
	pxor	%xmm2, %xmm2
	cvtsi2sdl	%r15d, %xmm2
	movsd	16(%rsp), %xmm7
	movapd	%xmm7, %xmm1
	mulsd	%xmm2, %xmm1
	movsd	8(%rsp), %xmm6
	movapd	%xmm6, %xmm0
	mulsd	%xmm6, %xmm0
	subsd	%xmm0, %xmm1
	movapd	%xmm2, %xmm0
	mulsd	.LC6(%rip), %xmm0
	mulsd	%xmm7, %xmm0
	movl	$0, %eax
	comisd	%xmm0, %xmm1
	jbe	.L130
	movsd	32(%rsp), %xmm0
	mulsd	%xmm2, %xmm0
	movsd	24(%rsp), %xmm7
	movapd	%xmm7, %xmm3
	mulsd	%xmm6, %xmm3
	subsd	%xmm3, %xmm0
	divsd	%xmm1, %xmm0
	movsd	%xmm0, (%r14)
	mulsd	%xmm6, %xmm0
	subsd	%xmm0, %xmm7
	movapd	%xmm7, %xmm1
	divsd	%xmm2, %xmm1
	movsd	%xmm1, 0(%rbp)
	movsd	(%r14), %xmm1
	pxor	%xmm0, %xmm0
	comisd	%xmm0, %xmm1
	seta	%al
	movzbl	%al, %eax
.L130:
	addq	$56, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
.L143:
	.cfi_restore_state
	call	sqrt@PLT
	jmp	.L134
.L138:
	movq	$0x000000000, 16(%rsp)
	movq	$0x000000000, 32(%rsp)
	movq	$0x000000000, 8(%rsp)
	movq	$0x000000000, 24(%rsp)
	jmp	.L131
	.cfi_endproc
.LFE53:
	.size	twin_fit_xi, .-twin_fit_xi
	.type	twin_fit, @function
twin_fit:
.LFB55:
	.cfi_startproc
	pushq	%r12
	.cfi_def_cfa_offset 16
	.cfi_offset 12, -16
	pushq	%rbp
	.cfi_def_cfa_offset 24
	.cfi_offset 6, -24
	pushq	%rbx
	.cfi_def_cfa_offset 32
	.cfi_offset 3, -32
	subq	$528, %rsp
	.cfi_def_cfa_offset 560
	movq	%rdi, %rbx
	leaq	16(%rsp), %rsi
	call	twin_points
	movq	48(%rbx), %r12
	cmpl	$1, %eax
	jle	.L146
	movl	%eax, %ebp
	movq	%rsp, %rcx
	leaq	8(%rsp), %rdx
	leaq	16(%rsp), %rdi
	movq	%r12, %xmm0
	movl	%eax, %esi
	call	twin_fit_xi
	testl	%eax, %eax
	jne	.L157
.L146:
	addq	$528, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 32
	popq	%rbx
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
.L157:
	.cfi_restore_state
	movsd	(%rsp), %xmm6
	movsd	8(%rsp), %xmm5
	leaq	16(%rsp), %rax
	movslq	%ebp, %rdx
	salq	$5, %rdx
	addq	%rax, %rdx
	pxor	%xmm3, %xmm3
	movapd	%xmm3, %xmm4
.L148:
	movsd	(%rax), %xmm0
	subsd	%xmm6, %xmm0
	divsd	%xmm5, %xmm0
	movsd	24(%rax), %xmm1
	movsd	8(%rax), %xmm2
	movapd	%xmm2, %xmm7
	mulsd	%xmm2, %xmm7
	mulsd	%xmm0, %xmm0
	mulsd	%xmm1, %xmm0
	divsd	%xmm2, %xmm0
	movapd	%xmm1, %xmm2
	mulsd	16(%rax), %xmm2
	divsd	%xmm7, %xmm2
	subsd	%xmm2, %xmm0
	addsd	%xmm0, %xmm4
	mulsd	%xmm1, %xmm1
	divsd	%xmm7, %xmm1
	addsd	%xmm1, %xmm3
	addq	$32, %rax
	cmpq	%rdx, %rax
	jne	.L148
	pxor	%xmm0, %xmm0
	comisd	%xmm0, %xmm3
	jbe	.L149
	divsd	%xmm3, %xmm4
	movq	%xmm4, %r12
.L149:
	pxor	%xmm0, %xmm0
	movq	%r12, %xmm5
	comisd	%xmm0, %xmm5
	jbe	.L146
	movq	%rsp, %rcx
	leaq	8(%rsp), %rdx
	leaq	16(%rsp), %rdi
	movq	%r12, %xmm0
	movl	%ebp, %esi
	call	twin_fit_xi
	testl	%eax, %eax
	je	.L146
	movq	%r12, 48(%rbx)
	movsd	8(%rsp), %xmm0
	movsd	%xmm0, 56(%rbx)
	movsd	(%rsp), %xmm0
	movsd	%xmm0, 64(%rbx)
	jmp	.L146
	.cfi_endproc
.LFE55:
	.size	twin_fit, .-twin_fit
	.type	twin_complexity, @function
twin_complexity:
.LFB111:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$24, %rsp
	.cfi_def_cfa_offset 48
	movl	%edi, %ebp
	movl	%edx, %ebx
	movl	%esi, %esi
	pxor	%xmm0, %xmm0
	cvtsi2sdq	%rsi, %xmm0
	mulsd	.LC1(%rip), %xmm0
	pxor	%xmm1, %xmm1
	ucomisd	%xmm0, %xmm1
	ja	.L173
	sqrtsd	%xmm0, %xmm0
	movsd	%xmm0, 8(%rsp)
.L163:
	movl	%ebp, %ebp
	pxor	%xmm0, %xmm0
	cvtsi2sdq	%rbp, %xmm0
	mulsd	.LC1(%rip), %xmm0
	pxor	%xmm1, %xmm1
	ucomisd	%xmm0, %xmm1
	ja	.L174
	sqrtsd	%xmm0, %xmm0
.L168:
	addsd	8(%rsp), %xmm0
	movl	%ebx, %ebx
	pxor	%xmm1, %xmm1
	cvtsi2sdq	%rbx, %xmm1
	mulsd	.LC7(%rip), %xmm1
	addsd	.LC8(%rip), %xmm1
	divsd	%xmm1, %xmm0
	addq	$24, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
.L173:
	.cfi_restore_state
	call	sqrt@PLT
	movsd	%xmm0, 8(%rsp)
	jmp	.L163
.L174:
	call	sqrt@PLT
	jmp	.L168
	.cfi_endproc
.LFE111:
	.size	twin_complexity, .-twin_complexity
	.type	twin_model_offset, @function
twin_model_offset:
.LFB56:
	.cfi_startproc
	pushq	%r12
	.cfi_def_cfa_offset 16
	.cfi_offset 12, -16
	pushq	%rbp
	.cfi_def_cfa_offset 24
	.cfi_offset 6, -24
	pushq	%rbx
	.cfi_def_cfa_offset 32
	.cfi_offset 3, -32
	subq	$512, %rsp
	.cfi_def_cfa_offset 544
	movq	%rdi, %rbp
	movq	%rsi, %rbx
	movq	%rsp, %rsi
	movq	%rbx, %rdi
	call	twin_points
	testl	%eax, %eax
	jne	.L191
.L176:
	addq	$512, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 32
	popq	%rbx
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
.L191:
	.cfi_restore_state
	leal	-1(%rax), %r12d
	movslq	%r12d, %rax
	salq	$5, %rax
	movsd	48(%rbx), %xmm0
	mulsd	24(%rsp,%rax), %xmm0
	addsd	16(%rsp,%rax), %xmm0
	divsd	8(%rsp,%rax), %xmm0
	pxor	%xmm1, %xmm1
	ucomisd	%xmm0, %xmm1
	ja	.L189
	sqrtsd	%xmm0, %xmm0
.L180:
	movslq	%r12d, %rax
	salq	$5, %rax
	movsd	(%rsp,%rax), %xmm1
	movsd	64(%rbx), %xmm3
	pxor	%xmm2, %xmm2
	comisd	%xmm2, %xmm0
	jbe	.L176
	subsd	%xmm3, %xmm1
	comisd	%xmm2, %xmm1
	jbe	.L176
	movsd	56(%rbx), %xmm2
	pxor	%xmm3, %xmm3
	comisd	%xmm3, %xmm2
	jbe	.L176
	mulsd	%xmm0, %xmm2
	divsd	%xmm2, %xmm1
	movapd	%xmm1, %xmm0
	call	log2@PLT
	movsd	.LC9(%rip), %xmm1
	call	fmax@PLT
	movsd	.LC2(%rip), %xmm1
	call	fmin@PLT
	movsd	%xmm0, 4024(%rbp)
	jmp	.L176
.L189:
	call	sqrt@PLT
	jmp	.L180
	.cfi_endproc
.LFE56:
	.size	twin_model_offset, .-twin_model_offset
	.section	.rodata.str1.1
.LC10:
	.string	"%10lld  "
	.text
	.type	trace, @function
trace:
.LFB35:
	.cfi_startproc
	pushq	%r12
	.cfi_def_cfa_offset 16
	.cfi_offset 12, -16
	pushq	%rbp
	.cfi_def_cfa_offset 24
	.cfi_offset 6, -24
	pushq	%rbx
	.cfi_def_cfa_offset 32
	.cfi_offset 3, -32
	subq	$208, %rsp
	.cfi_def_cfa_offset 240
	movq	%rdi, %rbx
	movq	%rdx, %r12
	movq	%rcx, 56(%rsp)
	movq	%r8, 64(%rsp)
	movq	%r9, 72(%rsp)
	testb	%al, %al
	je	.L195
	movaps	%xmm0, 80(%rsp)
	movaps	%xmm1, 96(%rsp)
	movaps	%xmm2, 112(%rsp)
	movaps	%xmm3, 128(%rsp)
	movaps	%xmm4, 144(%rsp)
	movaps	%xmm5, 160(%rsp)
	movaps	%xmm6, 176(%rsp)
	movaps	%xmm7, 192(%rsp)
.L195:
	movslq	14480(%rbx), %rax
	leaq	(%rax,%rax,4), %rax
	salq	$5, %rax
	leaq	6800(%rbx,%rax), %rbp
	movq	%rsi, %rcx
	leaq	.LC10(%rip), %rdx
	movl	$160, %esi
	movq	%rbp, %rdi
	movl	$0, %eax
	call	snprintf@PLT
	movl	$24, 8(%rsp)
	movl	$48, 12(%rsp)
	leaq	240(%rsp), %rdi
	movq	%rdi, 16(%rsp)
	leaq	32(%rsp), %rdi
	movq	%rdi, 24(%rsp)
	leaq	8(%rsp), %rcx
	movl	$160, %esi
	subl	%eax, %esi
	movslq	%esi, %rsi
	cltq
	leaq	0(%rbp,%rax), %rdi
	movq	%r12, %rdx
	call	vsnprintf@PLT
	movl	14480(%rbx), %eax
	leal	1(%rax), %edx
	movslq	%edx, %rax
	imulq	$715827883, %rax, %rax
	sarq	$35, %rax
	movl	%edx, %ecx
	sarl	$31, %ecx
	subl	%ecx, %eax
	leal	(%rax,%rax,2), %eax
	sall	$4, %eax
	subl	%eax, %edx
	movl	%edx, 14480(%rbx)
	movl	14484(%rbx), %eax
	cmpl	$47, %eax
	jg	.L192
	addl	$1, %eax
	movl	%eax, 14484(%rbx)
.L192:
	addq	$208, %rsp
	.cfi_def_cfa_offset 32
	popq	%rbx
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE35:
	.size	trace, .-trace
	.section	.rodata.str1.1
.LC11:
	.string	"set errbit %d"
	.text
	.type	set_error, @function
set_error:
.LFB49:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$8, %rsp
	.cfi_def_cfa_offset 32
	movq	%rdi, %rbx
	movl	%esi, %ecx
	movq	%rdx, %rbp
	movl	$1, %eax
	sall	%cl, %eax
	orl	%eax, 4624(%rdi)
	notl	%eax
	andl	%eax, 4628(%rdi)
	movslq	%esi, %rax
	movq	%rdx, 4640(%rdi,%rax,8)
	leaq	.LC11(%rip), %rdx
	movq	%rbp, %rsi
	movl	$0, %eax
	call	trace
	movq	%rbp, %rsi
	movq	%rbx, %rdi
	call	refresh
	addq	$8, %rsp
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE49:
	.size	set_error, .-set_error
	.section	.rodata.str1.8,"aMS",@progbits,1
	.align 8
.LC12:
	.string	"stream %d has more open frames than the guard allows"
	.text
	.type	open_frame, @function
open_frame:
.LFB60:
	.cfi_startproc
	pushq	%r12
	.cfi_def_cfa_offset 16
	.cfi_offset 12, -16
	pushq	%rbp
	.cfi_def_cfa_offset 24
	.cfi_offset 6, -24
	pushq	%rbx
	.cfi_def_cfa_offset 32
	.cfi_offset 3, -32
	movq	%rdi, %rbx
	movq	%rsi, %rax
	andl	$3, %eax
	leaq	(%rax,%rax,8), %rdx
	leaq	(%rax,%rdx,2), %rcx
	movl	$0, %edx
	cmpl	$0, 200(%rdi,%rcx,8)
	je	.L200
	movl	$0, %edx
	cmpq	208(%rdi,%rcx,8), %rsi
	jne	.L200
	leaq	200(%rdi,%rcx,8), %rdx
.L200:
	leaq	4032(%rbx), %rax
	movl	$0, %ebp
.L205:
	cmpl	$0, (%rax)
	je	.L210
	addl	$1, %ebp
	addq	$136, %rax
	cmpl	$4, %ebp
	jne	.L205
	leaq	200+model(%rip), %rax
	subq	%rax, %rbx
	sarq	$3, %rbx
	imull	$1653005083, %ebx, %esi
	leaq	.LC12(%rip), %rdi
	movl	$0, %eax
	call	fault
	movl	$0, %r12d
.L199:
	movq	%r12, %rax
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
.L210:
	.cfi_restore_state
	movslq	%ebp, %r9
	movq	%r9, %r8
	salq	$4, %r8
	leaq	(%r8,%r9), %rax
	leaq	4032(%rbx,%rax,8), %r12
	movq	$0, (%r12)
	movq	$0, 128(%r12)
	leaq	8(%r12), %rdi
	andq	$-8, %rdi
	movq	%r12, %rcx
	subq	%rdi, %rcx
	addl	$136, %ecx
	shrl	$3, %ecx
	movl	%ecx, %ecx
	movl	$0, %eax
	rep stosq
	leaq	(%r8,%r9), %rax
	movl	$1, 4032(%rbx,%rax,8)
	movq	%rsi, 4040(%rbx,%rax,8)
	testq	%rdx, %rdx
	je	.L202
	movl	16(%rdx), %eax
.L203:
	movslq	%ebp, %rbp
	movq	%rbp, %rdx
	salq	$4, %rdx
	addq	%rbp, %rdx
	movl	%eax, 4048(%rbx,%rdx,8)
	jmp	.L199
.L202:
	movl	116(%rbx), %edi
	subl	4008(%rbx), %esi
	movl	$1, %eax
	movl	%edi, %ecx
	salq	%cl, %rax
	subl	$1, %eax
	andl	%eax, %esi
	call	level_of_position
	jmp	.L203
	.cfi_endproc
.LFE60:
	.size	open_frame, .-open_frame
	.type	scale_bounded, @function
scale_bounded:
.LFB90:
	.cfi_startproc
	testl	%esi, %esi
	js	.L219
	movq	%rdi, %rax
	testq	%rdi, %rdi
	je	.L211
	movq	%rdx, %rax
	cmpl	$61, %esi
	jg	.L211
	movq	%rdx, %r8
	movl	%esi, %ecx
	sarq	%cl, %r8
	movq	%rdi, %rax
	salq	%cl, %rax
	cmpq	%rdx, %rax
	cmovg	%rdx, %rax
	cmpq	%rdi, %r8
	cmovl	%rdx, %rax
.L211:
	ret
.L219:
	movl	%esi, %ecx
	negl	%ecx
	movq	%rdi, %rax
	sarq	$63, %rax
	sarq	%cl, %rdi
	cmpl	$-63, %esi
	cmovle	%rax, %rdi
	cmpq	%rdi, %rdx
	movq	%rdi, %rax
	cmovle	%rdx, %rax
	ret
	.cfi_endproc
.LFE90:
	.size	scale_bounded, .-scale_bounded
	.type	alloc_model_offset, @function
alloc_model_offset:
.LFB100:
	.cfi_startproc
	pushq	%r14
	.cfi_def_cfa_offset 16
	.cfi_offset 14, -16
	pushq	%r13
	.cfi_def_cfa_offset 24
	.cfi_offset 13, -24
	pushq	%r12
	.cfi_def_cfa_offset 32
	.cfi_offset 12, -32
	pushq	%rbp
	.cfi_def_cfa_offset 40
	.cfi_offset 6, -40
	pushq	%rbx
	.cfi_def_cfa_offset 48
	.cfi_offset 3, -48
	subq	$384, %rsp
	.cfi_def_cfa_offset 432
	movq	%rdi, %r12
	movq	%rsi, %rbp
	movq	%rsp, %rsi
	movq	%rbp, %rdi
	call	fit_entries
	testl	%eax, %eax
	jne	.L223
.L220:
	addq	$384, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 48
	popq	%rbx
	.cfi_def_cfa_offset 40
	popq	%rbp
	.cfi_def_cfa_offset 32
	popq	%r12
	.cfi_def_cfa_offset 24
	popq	%r13
	.cfi_def_cfa_offset 16
	popq	%r14
	.cfi_def_cfa_offset 8
	ret
.L223:
	.cfi_restore_state
	subl	$1, %eax
	movl	0(%rbp), %edi
	movslq	%eax, %rbx
	leaq	(%rbx,%rbx), %r14
	leaq	(%r14,%rbx), %rax
	imulq	8(%rsp,%rax,8), %rdi
	sarq	$12, %rdi
	addq	16(%rsp,%rax,8), %rdi
	salq	$8, %rdi
	call	isqrt64
	movq	%rax, %r13
	addq	%rbx, %r14
	movq	(%rsp,%r14,8), %rdi
	subq	8(%rbp), %rdi
	testq	%rax, %rax
	jle	.L220
	testq	%rdi, %rdi
	jle	.L220
	call	log2_fixed
	movq	%rax, %rbx
	movq	%r13, %rdi
	call	log2_fixed
	subq	%rax, %rbx
	leaq	32768(%rbx), %rax
	subq	16(%rbp), %rax
	movl	$16384, %edx
	cmpq	%rdx, %rax
	cmovg	%rdx, %rax
	movq	$-16384, %rdx
	cmpq	%rdx, %rax
	cmovl	%rdx, %rax
	movq	%rax, 4016(%r12)
	jmp	.L220
	.cfi_endproc
.LFE100:
	.size	alloc_model_offset, .-alloc_model_offset
	.type	step6_ratio, @function
step6_ratio:
.LFB82:
	.cfi_startproc
	movq	%rdi, %rax
	movl	$0, %edx
	testq	%rdi, %rdi
	je	.L225
	bsrq	%rdi, %rdx
	xorq	$63, %rdx
	movl	$63, %edi
	subl	%edx, %edi
	cmpl	$15, %edi
	jg	.L226
	leal	-48(%rdx), %ecx
	salq	%cl, %rax
.L227:
	bsrq	%rsi, %r8
	xorq	$63, %r8
	movl	$63, %edx
	subl	%r8d, %edx
	cmpl	$15, %edx
	jg	.L228
	leal	-48(%r8), %ecx
	salq	%cl, %rsi
	movq	%rsi, %rcx
.L229:
	salq	$12, %rax
	cqto
	idivq	%rcx
	movl	$75, %edx
	subl	%r8d, %edx
	subl	%edi, %edx
.L225:
	movl	%edx, %edx
	ret
.L226:
	movl	$48, %ecx
	subl	%edx, %ecx
	sarq	%cl, %rax
	jmp	.L227
.L228:
	movl	$48, %ecx
	subl	%r8d, %ecx
	sarq	%cl, %rsi
	movq	%rsi, %rcx
	jmp	.L229
	.cfi_endproc
.LFE82:
	.size	step6_ratio, .-step6_ratio
	.type	fit_linear_step, @function
fit_linear_step:
.LFB94:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$40, %rsp
	.cfi_def_cfa_offset 96
	movl	%esi, 28(%rsp)
	movq	%rcx, 16(%rsp)
	testl	%esi, %esi
	jle	.L232
	movq	%rdi, %rbx
	movslq	%esi, %rax
	leaq	(%rax,%rax,2), %rax
	leaq	(%rdi,%rax,8), %r15
	movl	$0, %ebp
	movl	$0, %r12d
	movl	$0, %r14d
	movl	$0, %r13d
	movl	%edx, %eax
	movq	%rax, 8(%rsp)
.L233:
	movq	8(%rsp), %rdi
	imulq	8(%rbx), %rdi
	sarq	$12, %rdi
	addq	16(%rbx), %rdi
	salq	$8, %rdi
	call	isqrt64
	addq	%rax, %r13
	movq	(%rbx), %rdx
	addq	%rdx, %r14
	movq	%rax, %rcx
	imulq	%rax, %rcx
	addq	%rcx, %r12
	imulq	%rax, %rdx
	addq	%rdx, %rbp
	addq	$24, %rbx
	cmpq	%r15, %rbx
	jne	.L233
	movslq	28(%rsp), %rbx
	imulq	%rbx, %r12
	movq	%r13, %rax
	imulq	%r13, %rax
	movq	%r12, %rsi
	subq	%rax, %rsi
	movq	16(%rsp), %r15
	movq	%rsi, (%r15)
	movq	%rbp, %rdi
	imulq	%rbx, %rdi
	movq	%r13, %rax
	imulq	%r14, %rax
	subq	%rax, %rdi
	movq	%rdi, 8(%r15)
	sarq	$10, %r12
	movl	$1, %eax
	cmpq	%r12, %rsi
	jle	.L231
	testq	%rdi, %rdi
	jle	.L236
	call	step6_ratio
	movq	%rax, 24(%r15)
	movq	%rdx, 32(%r15)
	movl	32(%r15), %eax
	movl	%eax, 8(%rsp)
	movl	%eax, %esi
	negl	%esi
	movq	%r13, %rdi
	imulq	24(%r15), %rdi
	movabsq	$17592186044416, %rdx
	call	scale_bounded
	movq	%r14, %rdi
	subq	%rax, %rdi
	movq	%rbx, %rsi
	call	floor_div
	movl	$8388607, %edx
	cmpq	%rdx, %rax
	cmovg	%rdx, %rax
	movq	$-8388608, %rdx
	cmpq	%rdx, %rax
	cmovl	%rdx, %rax
	movq	%rax, 16(%r15)
	movl	$0, %eax
.L231:
	addq	$40, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
.L236:
	.cfi_restore_state
	movl	$2, %eax
	jmp	.L231
.L232:
	movq	16(%rsp), %rax
	movq	$0, (%rax)
	movq	$0, 8(%rax)
	movl	$1, %eax
	jmp	.L231
	.cfi_endproc
.LFE94:
	.size	fit_linear_step, .-fit_linear_step
	.type	fit_model, @function
fit_model:
.LFB96:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$520, %rsp
	.cfi_def_cfa_offset 576
	movq	%rdi, %rbp
	movl	(%rdi), %r15d
	leaq	128(%rsp), %rsi
	call	fit_entries
	movl	%eax, 28(%rsp)
	movl	$1, %ebx
	cmpl	$1, %eax
	jle	.L239
	movl	%eax, %esi
	leaq	80(%rsp), %rcx
	leaq	128(%rsp), %rdi
	movl	%r15d, %edx
	call	fit_linear_step
	movl	%eax, %ebx
	testl	%eax, %eax
	je	.L250
.L239:
	movl	%ebx, %eax
	addq	$520, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
.L250:
	.cfi_restore_state
	movq	88(%rsp), %rsi
	movq	80(%rsp), %rdi
	call	step6_ratio
	movq	%rax, 16(%rsp)
	movq	96(%rsp), %rax
	movq	%rax, (%rsp)
	movl	%edx, %eax
	negl	%eax
	movl	%eax, 24(%rsp)
	leaq	128(%rsp), %rbx
	movslq	28(%rsp), %rax
	leaq	(%rax,%rax,2), %rax
	leaq	(%rbx,%rax,8), %rax
	movq	%rax, 8(%rsp)
	movl	$0, %r13d
	movl	$0, %r14d
.L242:
	movq	(%rbx), %rax
	movq	(%rsp), %rcx
	subq	%rcx, %rax
	movq	%rax, %rdi
	negq	%rdi
	cmovs	%rax, %rdi
	movq	%rax, %r12
	sarq	$63, %r12
	testq	%rax, %rax
	movl	$1, %eax
	cmovg	%rax, %r12
	movq	16(%rsp), %rax
	imulq	%rax, %rdi
	movl	$1048575, %edx
	movl	24(%rsp), %esi
	call	scale_bounded
	imulq	%r12, %rax
	movq	8(%rbx), %rdx
	imulq	%rax, %rax
	sarq	$8, %rax
	subq	16(%rbx), %rax
	imulq	%rdx, %rax
	addq	%rax, %r14
	imulq	%rdx, %rdx
	addq	%rdx, %r13
	addq	$24, %rbx
	movq	8(%rsp), %rax
	cmpq	%rax, %rbx
	jne	.L242
	testq	%r13, %r13
	je	.L245
	testq	%r14, %r14
	jle	.L244
	movq	%r13, %rsi
	movq	%r14, %rdi
	call	step6_ratio
	movq	%rax, %rdi
	movl	$12, %esi
	subl	%edx, %esi
	movl	$65535, %edx
	call	scale_bounded
	movl	%eax, %r15d
	testl	%eax, %eax
	sete	%bl
	movzbl	%bl, %ebx
	addl	%ebx, %ebx
	jne	.L239
.L245:
	leaq	32(%rsp), %rcx
	leaq	128(%rsp), %rdi
	movl	%r15d, %edx
	movl	28(%rsp), %esi
	call	fit_linear_step
	movl	%eax, %ebx
	testl	%eax, %eax
	jne	.L239
	movl	%r15d, 0(%rbp)
	movq	48(%rsp), %rax
	movq	%rax, 8(%rbp)
	movq	56(%rsp), %rdi
	call	log2_fixed
	movslq	64(%rsp), %rdx
	salq	$12, %rdx
	subq	%rdx, %rax
	addq	$32768, %rax
	movl	$524287, %edx
	cmpq	%rdx, %rax
	cmovg	%rdx, %rax
	movq	$-524288, %rdx
	cmpq	%rdx, %rax
	cmovl	%rdx, %rax
	movq	%rax, 16(%rbp)
	movl	72(%rbp), %eax
	cmpl	$30, %eax
	ja	.L239
	addl	$1, %eax
	